# Pattern, aging, resume and event order cases

from dataclasses import dataclass, field

import casefile as cf
import network as nw
import packets as pk
import registers as rg
from budget_cases import (AGE_LIMIT, FULL_BUDGET, STATE_ADMITTED, STATE_MASK, STATE_PAUSED,
                          expect_pause_pair)
from hold_cases import budget_registers, check_window, state_is
from scenario import Scenario

STATE_QUEUED = 1
STATE_FLAGGED = 1 << 9
AGE_SATURATION = 255
EMPTY_TILE_TYPE = 14

# Short patterns: format, shift count and payload words of each stream, one row each
SHORT_PATTERNS = [(pk.FORMAT_LOAD_ONLY, 1, 3), (pk.FORMAT_LOAD_ONLY, 2, 4), (pk.FORMAT_COMPARE, 1, 3)]
SHORT_DIVISOR = 2
SHORT_WINDOW = 64

# Aging case: per-tile weight, patterns and tile of each stream, oldest first
AGED_STREAMS = [("A", 2, 4, 0), ("B", 5, 4, 1), ("C", 1, 16, 2), ("D", 1, 2, 3)]
AGED_BUDGET = 6
AGED_LIMIT = 1

# Resume case
RESUME_SETTLE = 200
RESUME_HOLD_CHECKS = 4
RESUME_HOLD_STEP = 500

# Empty tile set case: cycles from the OPEN to the first budget write, one round each
EMPTY_DELAYS = (10, 6, 8, 12, 14, 16, 20, 24, 9, 11)
EMPTY_ROUNDS_PER_PHASE = 5


def start(build, name, text, seed, max_cycles, tile_types=None):
    case = Scenario(f"{name}_{build.name}", build, tile_types or [0] * build.tiles, text, seed,
                    max_cycles)
    case.boot()
    case.finish_boot(check_table=False)
    case.budget(FULL_BUDGET)
    case.configure_nodes(case.everything(), fail_limit=16, offset=4, multicast=True)
    case.out.wait_drain(4000)
    return case


# Admission walk with aging

@dataclass
class Queued:
    name: str
    weight: int
    tiles: frozenset
    passes: int = 0


@dataclass
class AgingAdmission:
    """Stream control's admission walk at the level of admissions and releases.

    Streams are given oldest first and all have their weight known. Nothing is paused, so no
    stream is exempt through a paused tile."""
    budget: int
    age_limit: int
    queued: list
    admitted: dict = field(default_factory=dict)
    log: list = field(default_factory=list)

    def aged(self, stream):
        return self.age_limit != 0 and stream.passes >= self.age_limit

    def pick(self):
        left = self.budget - sum(stream.weight for stream in self.admitted.values())
        held = set().union(*(stream.tiles for stream in self.admitted.values()))
        for stream in self.queued:
            if stream.weight > left and not self.aged(stream):
                continue
            if stream.weight <= left and not stream.tiles & held:
                return stream

            # An aged stream that is not exempt holds back every younger one
            if self.aged(stream) and stream.weight <= self.budget:
                return None
        return None

    def settle(self):
        while True:
            stream = self.pick()
            if stream is None:
                return
            position = self.queued.index(stream)
            for older in self.queued[:position]:
                older.passes = min(older.passes + 1, AGE_SATURATION)
            del self.queued[position]
            stream.passes = 0
            self.admitted[stream.name] = stream
            self.log.append(("admitted", stream.name))

    def release(self, name):
        del self.admitted[name]
        self.log.append(("done", name))
        self.settle()


def aging_orders(streams, budget, age_limit, release_order):
    """Admissions and releases of streams opened together, with releases in the given order."""
    model = AgingAdmission(budget, age_limit,
                           [Queued(name, weight, frozenset(tiles)) for name, weight, tiles in streams])
    model.settle()
    first_wave = [name for _, name in model.log]
    for name in release_order:
        if name not in model.admitted:
            raise ValueError(f"stream {name} released before it was admitted")
        model.release(name)
    if model.admitted:
        raise ValueError("release order leaves streams admitted")
    return first_wave, model.log


# Whole patterns with S x R under 32

def short_pattern_case(build):
    grid = build.grid
    case = start(build, "short_patterns",
                 "load-only and compare streams whose patterns are shorter than a payload word",
                 2101, 60000)
    results = {}
    specs = []
    for row, (fmt, shift_count, words) in enumerate(SHORT_PATTERNS):
        record_bits = 24 if fmt == pk.FORMAT_COMPARE else 8
        records = words * 32 // record_bits
        assert records * record_bits == words * 32 and shift_count * record_bits < 32
        rect = pk.Rect(0, row, grid - 1, row, pk.TYPE_ANY)
        spec = case.make_stream(40 + row, rect, patterns=records // shift_count,
                                shift_count=shift_count, divisor=SHORT_DIVISOR, window=SHORT_WINDOW,
                                fails=1, fmt=fmt)
        packets = spec.data_packets()
        assert len(packets) == 1 and len(packets[0].payload) == words
        assert len(spec.records) == records and spec.patterns == records // shift_count
        specs.append(spec)

    # One stream at a time, each on a row of its own
    for spec in specs:
        _, results[spec.number] = case.expect_stream(spec)
        case.expect_fails(spec, results[spec.number])
        case.out.expect_event_pattern([spec.number])
        case.send_stream(spec)
        case.out.wait_drain(case.stream_cycles(spec))
        case.check_stream_stats(spec, results[spec.number])
        for index in case.chip.members(spec.rect):
            case.read_node(index, nw.NODE_PATTERNS)
        case.out.wait_drain(4000)
    return case


# Aged stream holding back a younger one

def aged_block_case(build):
    case = Scenario(f"aged_block_{build.name}", build, [0] * build.tiles,
                    "an aged stream that does not fit holds back a younger stream that does",
                    2102, 80000)
    case.boot()

    specs = {}
    for position, (name, weight, patterns, tx) in enumerate(AGED_STREAMS):
        specs[name] = case.make_stream(50 + position, pk.Rect(tx, 0, tx, 0, pk.TYPE_ANY),
                                       patterns=patterns, divisor=4, window=0, weight=weight,
                                       fails=1)

    # Releases in the order the stream lengths give: A, then B, then D inside C's run
    model_streams = [(name, case.chip.stream_weight(specs[name]),
                      case.chip.members(specs[name].rect)) for name, *_ in AGED_STREAMS]
    first_wave, log = aging_orders(model_streams, AGED_BUDGET, AGED_LIMIT, ["A", "B", "D", "C"])
    assert first_wave == ["A", "C"]
    number = {name: spec.number for name, spec in specs.items()}
    event = {"admitted": pk.EVENT_ADMITTED, "done": pk.EVENT_DONE}

    # Expect every stream, and the model's order wherever a release lies between two events.
    # Events of one wave of admissions leave egress in no fixed order.
    results = {}
    for name, *_ in AGED_STREAMS:
        _, results[name] = case.expect_stream(specs[name])
        case.expect_fails(specs[name], results[name])
    for later, (kind, name) in enumerate(log):
        if kind != "admitted":
            continue
        for earlier in range(later):
            if any(entry[0] == "done" for entry in log[earlier + 1:later]) \
                    or log[earlier][0] == "done":
                first_kind, first_name = log[earlier]
                if first_name != name:
                    case.out.expect_order(number[first_name], event[first_kind], number[name],
                                          pk.EVENT_ADMITTED)
    case.out.expect_event_pattern([spec.number for spec in specs.values()])

    # Open all four and set the budget and age limit during the repair boot
    for name, *_ in AGED_STREAMS:
        case.out.packet(specs[name].open_packet(), cf.PKT_OPEN)
    case.budget(AGED_BUDGET)
    case.out.apb_write(AGE_LIMIT, AGED_LIMIT)
    case.out.apb_read(rg.STATUS, 0, rg.STATUS_REPAIR_DONE)
    for name, *_ in AGED_STREAMS:
        state_is(case, number[name], STATE_QUEUED)
    for name, *_ in AGED_STREAMS:
        for packet in specs[name].data_packets():
            case.out.packet(packet, cf.PKT_QUEUE)
        case.out.packet(specs[name].close_packet(), cf.PKT_QUEUE)

    # After repair-done A and C run, B is aged and D must wait behind it
    case.out.apb_poll(rg.STATUS, rg.STATUS_REPAIR_DONE, rg.STATUS_REPAIR_DONE, 40000)
    case.out.wait_event(number["C"], pk.EVENT_ADMITTED, 4000)
    case.out.idle(100)
    state_is(case, number["A"], STATE_ADMITTED)
    state_is(case, number["C"], STATE_ADMITTED)
    case.out.apb_read(rg.stream_word(number["B"], rg.STREAM_STATE), STATE_QUEUED,
                      STATE_MASK | STATE_FLAGGED)
    state_is(case, number["D"], STATE_QUEUED)
    budget_registers(case, AGED_BUDGET, sum(case.chip.stream_weight(specs[name]) for name in "AC"))

    case.out.wait_drain(40000)
    for name, *_ in AGED_STREAMS:
        check_window(case, specs[name], results[name], drops=0)
    return case


# Paused stream held by its paused event

def held_resume_case(build):
    case = start(build, "held_resume",
                 "a paused stream stays paused until its paused event has left egress", 2103,
                 60000)
    rect = pk.Rect(0, 0, 3, 1, pk.TYPE_ANY)
    spec = case.make_stream(7, rect, patterns=12, shift_count=28, divisor=3, window=0, weight=1,
                            fails=0, fmt=pk.FORMAT_LOAD_ONLY)
    members = case.chip.members(rect)
    _, results = case.expect_stream(spec)
    expect_pause_pair(case, spec.number)
    case.out.expect_event_pattern([spec.number])

    # Run, then hold egress and pause the stream
    case.out.packet(spec.open_packet(), cf.PKT_OPEN | cf.PKT_QUEUE)
    for packet in spec.data_packets():
        case.out.packet(packet, cf.PKT_QUEUE)
    case.out.packet(spec.close_packet(), cf.PKT_QUEUE)
    case.out.wait_event(spec.number, pk.EVENT_ADMITTED, 4000)
    case.out.idle(RESUME_SETTLE)
    case.out.egress_ready(0, 1)
    case.budget(0)
    case.out.apb_poll(rg.stream_word(spec.number, rg.STREAM_STATE), STATE_MASK, STATE_PAUSED, 20000)
    budget_registers(case, 0, 0)

    # Raise the budget with the paused event still waiting for TREADY
    for index in members:
        case.out.save_strobes(index)
    case.budget(FULL_BUDGET)
    for _ in range(RESUME_HOLD_CHECKS):
        case.out.idle(RESUME_HOLD_STEP)
        state_is(case, spec.number, STATE_PAUSED)
        budget_registers(case, FULL_BUDGET, 0)
        for index in members:
            case.out.check_no_strobes(index)

    # Drain; the stream resumes and finishes
    case.out.egress_ready(1, 0)
    case.out.wait_event(spec.number, pk.EVENT_RESUMED, 4000)
    case.out.wait_drain(case.stream_cycles(spec))
    check_window(case, spec, results, drops=0)
    return case


# Events of a stream with an empty tile set

def empty_set_case(build):
    grid = build.grid
    case = start(build, "empty_set_events",
                 "a stream with an empty tile set opened under rapid budget changes", 2104,
                 80000)
    everything = pk.Rect(0, 0, grid - 1, grid - 1, EMPTY_TILE_TYPE)
    assert not case.chip.members(everything)
    rounds = [EMPTY_DELAYS[start_round:start_round + EMPTY_ROUNDS_PER_PHASE]
              for start_round in range(0, len(EMPTY_DELAYS), EMPTY_ROUNDS_PER_PHASE)]
    number = 10
    for phase, delays in enumerate(rounds):
        # Two streams that stay admitted until their CLOSE, so they hold weight throughout
        holders = [case.make_stream(2 * phase + row, pk.Rect(0, row, grid - 1, row, pk.TYPE_ANY),
                                    patterns=2, shift_count=28, divisor=16, window=0, weight=1,
                                    fails=0, fmt=pk.FORMAT_LOAD_ONLY)
                   for row in range(2)]
        results = {}
        for spec in holders:
            _, results[spec.number] = case.expect_stream(spec)
            for _ in range(4 * len(delays)):
                for code in (pk.EVENT_PAUSED, pk.EVENT_RESUMED):
                    case.out.expect_egress(pk.stream_event(spec.number, code), cf.EGRESS_MAY_DROP)
        case.out.expect_event_pattern([spec.number for spec in holders])
        for spec in holders:
            case.out.packet(spec.open_packet(), cf.PKT_OPEN)
            for packet in spec.data_packets():
                case.out.packet(packet, cf.PKT_WAIT_CREDIT)
        for spec in holders:
            case.out.wait_event(spec.number, pk.EVENT_ADMITTED, 4000)
        case.out.egress_ready(0, 0, 50)

        for round_number, delay in enumerate(delays):
            values = [0, FULL_BUDGET] * 3
            if round_number % 2:
                values = [FULL_BUDGET] + values
            case.out.expect_egress(pk.stream_event(number, pk.EVENT_ADMITTED))
            case.out.expect_egress(pk.stream_event(number, pk.EVENT_DONE))
            for _ in range(values.count(0)):
                for code in (pk.EVENT_PAUSED, pk.EVENT_RESUMED):
                    case.out.expect_egress(pk.stream_event(number, code), cf.EGRESS_MAY_DROP)
            case.out.expect_event_pattern([number])

            # OPEN and CLOSE back to back, then the writes in consecutive accesses
            case.out.packet(pk.open_command(number, everything, weight=1, capture_window=0,
                                            shift_count=16), cf.PKT_OPEN | cf.PKT_NO_GAP)
            case.out.packet(pk.close_command(number, everything), cf.PKT_NO_GAP)
            case.out.idle(max(delay - 5, 1))
            for value in values:
                case.budget(value)
            case.out.wait_event(number, pk.EVENT_DONE, 4000)
            case.out.apb_read(rg.stream_word(number, rg.STREAM_STATE),
                              rg.STATE_DONE | rg.STATE_CLOSED | rg.STATE_END_SENT, 0x1F)
            case.out.apb_read(rg.stream_word(number, rg.STREAM_WEIGHT), 0)
            number += 1

        # Close the holders and drain
        for spec in holders:
            case.out.packet(spec.close_packet())
        case.out.egress_ready(1, 0)
        case.out.wait_drain(20000)
        for spec in holders:
            check_window(case, spec, results[spec.number], drops=0)
    return case


CASES = {
    "short_patterns": short_pattern_case,
    "aged_block": aged_block_case,
    "held_resume": held_resume_case,
    "empty_set_events": empty_set_case,
}

BUILD_LIST = {name: ["small"] for name in CASES}
