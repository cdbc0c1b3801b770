# Egress hold, extra pause, error hold and heavy fail cases

import casefile as cf
import mbist
import packets as pk
import redundancy as ra
import registers as rg
import repair_cases as rc
import reset_cases as rs
from budget_cases import (FULL_BUDGET, STATE_ADMITTED, STATE_MASK, STATE_PAUSED,
                          STREAM_PAUSED_CYCLES, expect_pause_pair, four_types, hop_count,
                          queue_streams, rect_weight)
from scenario import Scenario

STATE_QUEUED = 1
STATUS_BUDGET_PENDING = 1 << 1
HOLD_CHECKS = 6
HOLD_STEP = 5000
RESUME_TIMEOUT = 3000
DONE_TIMEOUT = 200000

# Write delays of the one-pause rounds
PAUSE_ROUND_GAPS = (300, 457, 611, 389)

# Rounds of the release case, one cycle of write delay apart. In the first runs the short
# stream was released 77 to 95 cycles after its end marker was seen, so the delays run across
# that point.
RACE_FIRST_DELAY = 50
RACE_ROUNDS = 61
RACE_LONG_PATTERNS = 150

# Completion timeout of the error hold case, and the MBIST engine's intervals
ERROR_TIMEOUT = 300
ERROR_DELAY = 70
CHOICE_CYCLES = 4
LINK_WAIT = 40
GOVERNOR_CYCLES = 4
ENGINE_START = 647
ENGINE_DRAIN = 14
DONE_FLITS = 6
PAUSED_FLITS = 1

# Heavy fail case
HEAVY_PATTERNS = 4
HEAVY_FAIL_SLOTS = 30
THROTTLE_HIGH = 1
THROTTLE_LOW = 3


def budget_registers(case, live, admitted, pausing=0):
    case.out.apb_read(rg.LIVE_BUDGET, live, 0xFFFF)
    case.out.apb_read(rg.ADMITTED_WEIGHT, admitted, 0xFFFF)
    case.out.apb_read(rg.PAUSING_WEIGHT, pausing, 0xFFFF)
    case.out.apb_read(rg.STATUS, 0, STATUS_BUDGET_PENDING)


def state_is(case, number, state):
    case.out.apb_read(rg.stream_word(number, rg.STREAM_STATE), state, STATE_MASK)


def check_window(case, spec, results, drops=None):
    """Stream window after done; drops 0 or None (left to the global count)."""
    members = case.chip.members(spec.rect)
    packets = spec.data_packets()
    word = lambda index: rg.stream_word(spec.number, index)
    case.out.apb_read(word(rg.STREAM_STATE), rg.STATE_DONE | rg.STATE_CLOSED | rg.STATE_END_SENT,
                      0x01FF01FF)
    case.out.apb_read(word(rg.STREAM_PACKETS), len(packets))
    case.out.apb_read(word(rg.STREAM_FLITS), sum(len(packet.words) for packet in packets))
    case.out.apb_read_diff(word(rg.STREAM_SHIFT_SLOTS), word(rg.STREAM_LOST),
                           len(spec.records) * len(members))
    case.out.apb_read(word(rg.STREAM_FAILS), sum(result.failing_slots for result in results.values()))
    case.out.apb_read(word(rg.STREAM_OVERFLOWS), sum(result.overflows for result in results.values()))
    if drops is not None:
        case.out.apb_read(word(rg.STREAM_EGRESS_DROPS), drops)
    case.out.apb_read(word(rg.STREAM_CAPTURE_ERRORS), 0)
    case.out.apb_read(word(rg.STREAM_WEIGHT), case.chip.stream_weight(spec))

    # Log the lost strobes and paused cycles, which the case does not bound
    case.out.apb_read_save(word(rg.STREAM_LOST), 0)
    case.out.apb_read_save(word(STREAM_PAUSED_CYCLES), 0)


def start_case(build, name, text, seed, max_cycles, tile_types=None):
    case = Scenario(f"{name}_{build.name}", build, tile_types or [0] * build.tiles, text, seed,
                    max_cycles)
    case.boot()
    case.finish_boot(check_table=False)
    case.budget(FULL_BUDGET)
    return case


def egress_hold_case(build):
    grid = build.grid
    case = start_case(build, "egress_hold",
                      "streams paused with egress held, a stream opened behind them, then drained",
                      1931, 400000)
    case.configure_nodes(case.everything(), fail_limit=16, offset=4, multicast=True)
    case.out.wait_drain(4000)

    # Three running streams on rows of their own, and a fourth opened during the hold
    rows = [pk.Rect(0, row, grid - 1, row, pk.TYPE_ANY) for row in range(4)]
    oldest = case.make_stream(10, rows[0], patterns=12, divisor=4, window=64, weight=2, fails=3)
    middle = case.make_stream(11, rows[1], patterns=10, divisor=5, window=64, weight=3, fails=3)
    youngest = case.make_stream(12, rows[2], patterns=8, divisor=6, window=64, weight=1, fails=3)
    late = case.make_stream(13, rows[3], patterns=4, divisor=4, window=64, weight=1, fails=3)
    running = [oldest, middle, youngest]
    results = {}
    for spec in running + [late]:
        _, results[spec.number] = case.expect_stream(spec)
        case.expect_fails(spec, results[spec.number], cf.EGRESS_MAY_DROP)
    for spec in running:
        expect_pause_pair(case, spec.number)
    case.out.expect_order(oldest.number, pk.EVENT_RESUMED, middle.number, pk.EVENT_RESUMED)
    case.out.expect_order(middle.number, pk.EVENT_RESUMED, youngest.number, pk.EVENT_RESUMED)
    for spec in running:
        case.out.expect_order(spec.number, pk.EVENT_PAUSED, late.number, pk.EVENT_ADMITTED)

    # Hold egress, then pause every running stream
    queue_streams(case, running)
    case.out.idle(600)
    case.out.egress_ready(0, 1)
    case.budget(0)
    for spec in running:
        case.out.apb_poll(rg.stream_word(spec.number, rg.STREAM_STATE), STATE_MASK, STATE_PAUSED,
                          20000)
    budget_registers(case, 0, 0)

    # Raise the budget and open a stream on free tiles, all with egress still held
    case.budget(FULL_BUDGET)
    queue_streams(case, [late])
    for _ in range(HOLD_CHECKS):
        case.out.idle(HOLD_STEP)
        for spec in running:
            state_is(case, spec.number, STATE_PAUSED)
        state_is(case, late.number, STATE_QUEUED)
        budget_registers(case, FULL_BUDGET, 0)

    # Drain egress; the streams resume oldest first and the queued one follows
    case.out.egress_ready(1, 0)
    case.out.wait_event(youngest.number, pk.EVENT_RESUMED, RESUME_TIMEOUT)
    case.out.watch_budget(cf.ANY_STREAM, pk.EVENT_DONE, len(running) + 1, DONE_TIMEOUT)
    case.out.wait_drain(DONE_TIMEOUT)
    for spec in running + [late]:
        check_window(case, spec, results[spec.number])
    case.out.check_drops(rg.ERR_EGRESS_DROP)
    budget_registers(case, FULL_BUDGET, 0)
    return case


def one_pause_case(build):
    grid = build.grid
    case = start_case(build, "budget_one_pause",
                      "decreases that need exactly one pause with four streams running",
                      1932, 400000)
    case.configure_nodes(case.everything(), fail_limit=16, offset=4, multicast=True)
    case.out.wait_drain(4000)

    # Four long streams, one per row, the youngest heaviest with the second
    rows = [pk.Rect(0, row, grid - 1, row, pk.TYPE_ANY) for row in range(4)]
    setup = [(6, 1), (7, 2), (6, 1), (8, 2)]
    specs = [case.make_stream(30 + row, rows[row], patterns=30, divisor=divisor, window=64,
                              weight=weight, fails=3)
             for row, (divisor, weight) in enumerate(setup)]
    weights = [rect_weight(case, spec) for spec in specs]
    total = sum(weights)
    youngest, second = specs[3], specs[2]

    # Exactly one pause is needed, and the second youngest fits back in once the youngest is out
    targets = [total - weights[3], total - 1, total - weights[3], total - 1]
    assert all(total - weights[3] <= target < total for target in targets)
    results = {}
    for spec in specs:
        _, results[spec.number] = case.expect_stream(spec)
        case.expect_fails(spec, results[spec.number])
    for _ in targets:
        expect_pause_pair(case, youngest.number)
        case.out.expect_egress(pk.stream_event(second.number, pk.EVENT_PAUSED), cf.EGRESS_MAY_DROP)
        case.out.expect_egress(pk.stream_event(second.number, pk.EVENT_RESUMED), cf.EGRESS_MAY_DROP)

    queue_streams(case, specs)
    case.out.idle(600)
    for gap, target in zip(PAUSE_ROUND_GAPS, targets):
        case.out.idle(gap)
        case.budget(target)
        case.out.apb_poll(rg.stream_word(youngest.number, rg.STREAM_STATE), STATE_MASK, STATE_PAUSED,
                          20000)
        case.out.apb_poll(rg.LIVE_BUDGET, 0xFFFF, target, 20000)

        # Every paused stream that fits is back, and only the youngest stays paused
        case.out.apb_poll(rg.ADMITTED_WEIGHT, 0xFFFF, total - weights[3], RESUME_TIMEOUT)
        for spec in specs[:3]:
            state_is(case, spec.number, STATE_ADMITTED)
        state_is(case, youngest.number, STATE_PAUSED)
        budget_registers(case, target, total - weights[3])
        case.out.apb_read_save(rg.stream_word(second.number, STREAM_PAUSED_CYCLES), 0)
        case.out.idle(200)
        state_is(case, youngest.number, STATE_PAUSED)
        budget_registers(case, target, total - weights[3])

        # Raise it again for the youngest
        case.budget(FULL_BUDGET)
        case.out.apb_poll(rg.stream_word(youngest.number, rg.STREAM_STATE), STATE_MASK,
                          STATE_ADMITTED, RESUME_TIMEOUT)

    case.out.watch_budget(cf.ANY_STREAM, pk.EVENT_DONE, len(specs), DONE_TIMEOUT)
    case.out.wait_drain(DONE_TIMEOUT)
    for spec in specs:
        check_window(case, spec, results[spec.number], drops=0)
    return case


def release_pause_case(build):
    grid = build.grid
    case = start_case(build, "budget_release_pause",
                      "decreases written across the release of a stream whose end marker is out",
                      1935, 600000)
    case.configure_nodes(case.everything(), fail_limit=16, offset=4, multicast=True)
    case.out.wait_drain(4000)

    # Three long streams on rows 0 to 2, and short streams on row 3 that end one per round
    rows = [pk.Rect(0, row, grid - 1, row, pk.TYPE_ANY) for row in range(4)]
    setup = [(6, 1), (7, 2), (6, 1)]
    long_specs = [case.make_stream(60 + row, rows[row], patterns=RACE_LONG_PATTERNS, divisor=divisor,
                                   window=64, weight=weight, fails=3)
                  for row, (divisor, weight) in enumerate(setup)]
    oldest, middle, youngest = long_specs
    numbers = [number for number in range(build.streams)
               if number not in {spec.number for spec in long_specs}]
    assert len(numbers) >= RACE_ROUNDS
    long_weight = sum(rect_weight(case, spec) for spec in long_specs)
    results = {}
    for spec in long_specs:
        _, results[spec.number] = case.expect_stream(spec)
        case.expect_fails(spec, results[spec.number])
    queue_streams(case, long_specs)
    case.out.idle(600)

    # The target needs the two youngest long streams paused until the short stream is released.
    # Either may be paused, or one more than the admitted total needed, so their events are free.
    for round_number in range(RACE_ROUNDS):
        short = case.make_stream(numbers[round_number], rows[3], patterns=2, divisor=2, window=0, weight=2,
                                 fails=0)
        assert rect_weight(case, youngest) < rect_weight(case, short) \
            <= rect_weight(case, youngest) + rect_weight(case, middle)
        _, short_results = case.expect_stream(short)
        for spec in (middle, youngest):
            for event in (pk.EVENT_PAUSED, pk.EVENT_RESUMED):
                case.out.expect_egress(pk.stream_event(spec.number, event), cf.EGRESS_MAY_DROP)
        queue_streams(case, [short])
        case.out.apb_poll(rg.stream_word(short.number, rg.STREAM_STATE), rg.STATE_END_SENT,
                          rg.STATE_END_SENT, 20000)
        case.out.idle(RACE_FIRST_DELAY + round_number)
        case.budget(long_weight)
        case.out.apb_poll(rg.LIVE_BUDGET, 0xFFFF, long_weight, 20000)
        case.out.wait_event(short.number, pk.EVENT_DONE, 20000)

        # Once the short stream is gone every long stream fits, so none stays paused
        case.out.apb_poll(rg.ADMITTED_WEIGHT, 0xFFFF, long_weight, RESUME_TIMEOUT)
        for spec in long_specs:
            state_is(case, spec.number, STATE_ADMITTED)
        budget_registers(case, long_weight, long_weight)
        for spec in (middle, youngest):
            case.out.apb_read_save(rg.stream_word(spec.number, STREAM_PAUSED_CYCLES), 0)
        case.budget(FULL_BUDGET)

    case.out.watch_budget(cf.ANY_STREAM, pk.EVENT_DONE, len(long_specs) + RACE_ROUNDS, DONE_TIMEOUT)
    case.out.wait_drain(DONE_TIMEOUT)
    for spec in long_specs:
        check_window(case, spec, results[spec.number], drops=0)
    return case


def check_mbist_sums(case, number, runs, weight, state):
    """Done sums of an MBIST stream and its state word, held bit included."""
    done = [sum(run.done_words()[word] for run in runs.values()) for word in range(5)]
    word = lambda index: rg.stream_word(number, index)
    case.out.apb_read(word(rg.STREAM_STATE), state, rs.STATE_WORD_MASK)
    for index, value in zip((rg.STREAM_SHIFT_SLOTS, rg.STREAM_LOST, rg.STREAM_FAILS,
                             rg.STREAM_OVERFLOWS, rg.STREAM_CAPTURE_ERRORS), done):
        case.out.apb_read(word(index), value)
    case.out.apb_read(word(rg.STREAM_WEIGHT), weight)


def error_hold_bound(build, case, mbist_rect, scan_rect):
    """The decrease bound of the stream control chapter with the abort in place of the drain.

    Both streams are paused, the MBIST stream at the write and the scan stream once the MBIST
    stream's weight is back in the admitted total. The pause of an MBIST stream during its
    read-back waits for the next operation boundary, at most the engine's start interval after
    the setup marker. The stream times out meanwhile, its error is raised within the error delay
    after the timeout, and its abort marker takes the link as a pause marker would. The done
    pulse follows within the engine's drain. Every tile sends a paused response, and every MBIST
    tile a done response.
    """
    mbist_tiles = case.chip.members(mbist_rect)
    tiles = mbist_tiles + case.chip.members(scan_rect)
    hops = max(hop_count(build, index) for index in tiles)
    streams = 2
    choice = CHOICE_CYCLES + streams
    link_wait = LINK_WAIT + 2 * streams
    answer = ENGINE_START + ENGINE_DRAIN
    backlog = len(mbist_tiles) * DONE_FLITS
    return (choice + ERROR_TIMEOUT + ERROR_DELAY + link_wait + 3 * hops + answer + 3 * hops
            + len(tiles) * PAUSED_FLITS + backlog + GOVERNOR_CYCLES)


def error_hold_case(build):
    grid = build.grid
    case = rc.RepairScenario(f"error_hold_{build.name}", build, [0] * build.tiles,
                             "a pausing MBIST stream times out in its read-back while the decrease waits for its weight",
                             1933, 400000)
    case.boot_fields({})
    case.finish_boot(check_table=False)
    case.budget(FULL_BUDGET)
    case.configure_nodes(case.everything(), fail_limit=16, offset=4, multicast=True)

    # MBIST on row 0, heavier than the target, and an older scan stream on row 2 that fits it
    mbist_rect = pk.Rect(0, 0, grid - 1, 0, pk.TYPE_ANY)
    members = case.chip.members(mbist_rect)
    program = mbist.march_c_minus(mbist.CHECKERBOARD)
    layout = {0: mbist.Geometry(16, 1, 24), 1: mbist.Geometry(20, 2, 16)}
    enables = {}
    for index in members:
        faults = {memory: rs.cell_faults(case.rng, geometry, 2) for memory, geometry in layout.items()}
        case.configure_memories(index, {memory: (geometry, faults[memory])
                                        for memory, geometry in layout.items()})
        enables[index] = sum(1 << memory for memory in layout)
    case.set_enables(enables)
    case.write_program(mbist_rect, program, enables)
    case.out.wait_drain(8000)

    scan = case.make_stream(20, pk.Rect(0, 2, grid - 1, 2, pk.TYPE_ANY), patterns=16, divisor=4,
                            window=64, weight=1, fails=0)
    number = 21
    mbist_weight = 2 * len(members)
    scan_weight = rect_weight(case, scan)
    target = mbist_weight - 2
    assert scan_weight <= target < mbist_weight
    bound = error_hold_bound(build, case, mbist_rect, scan.rect)

    # The timed-out stream's weight returns to the admitted total, so the scan stream is paused as
    # well, and it resumes once the decrease is over
    _, scan_results = case.expect_stream(scan)
    case.expect_fails(scan, scan_results)
    expect_pause_pair(case, scan.number)

    # The cut run tests nothing: the pause holds the engine at its first operation
    cut = {}
    for index in members:
        cut[index] = ra.run_tile(case.memories[index], program, 0, case.chains[index])
        rs.set_run_registers(case, index, cut[index])
        case.chip.registers[index][mbist.REG_STATUS] = rs.MBIST_STATUS_ENDED | rs.MBIST_STATUS_ABORTED
        case.chip.registers[index][rs.MBIST_OPERATIONS] = 0
        case.out.expect_readback(index, rc.READBACK_SHIFTS)
        case.out.tile_mode(index, cf.TILE_IDLE)
    case.out.expect_egress(pk.stream_event(number, pk.EVENT_ADMITTED))
    case.out.expect_egress(pk.stream_event(number, pk.EVENT_ERROR))
    case.out.expect_order(number, pk.EVENT_ADMITTED, number, pk.EVENT_ERROR)

    # Open both, then lower the target early in the MBIST stream's read-back
    case.out.apb_write(rg.STREAM_TIMEOUT, ERROR_TIMEOUT)
    queue_streams(case, [scan])
    case.out.wait_event(scan.number, pk.EVENT_ADMITTED, 4000)
    case.out.packet(pk.open_command(number, mbist_rect, mode=pk.MODE_MBIST, weight=2,
                                    capture_window=0, shift_count=0), cf.PKT_OPEN | cf.PKT_QUEUE)
    case.out.packet(pk.close_command(number, mbist_rect), cf.PKT_QUEUE)
    case.out.wait_event(number, pk.EVENT_ADMITTED, 4000)
    case.out.idle(10)
    case.out.measure_poll(rg.BUDGET, target, rg.LIVE_BUDGET, 0xFFFF, target, bound, 4 * bound,
                          number, pk.EVENT_ERROR, ERROR_TIMEOUT)
    case.out.apb_write(rg.STREAM_TIMEOUT, rs.DEFAULT_TIMEOUT)

    # Released with every done response counted, and the scan stream charged alone
    check_mbist_sums(case, number, cut, 2 * len(cut),
                     rs.STATE_ERROR | rg.STATE_CLOSED | rg.STATE_END_SENT)
    case.out.apb_poll(rg.ADMITTED_WEIGHT, 0xFFFF, scan_weight, RESUME_TIMEOUT)
    budget_registers(case, target, scan_weight)
    for index in members:
        case.read_node(index, mbist.REG_STATUS, 2)
        case.read_signature(index)

    # The scan stream finishes, and the same number then runs the whole program
    case.budget(FULL_BUDGET)
    case.out.wait_drain(case.stream_cycles(scan))
    check_window(case, scan, scan_results, drops=0)
    for index in members:
        case.out.tile_mode(index, cf.TILE_CHECKED)
    case.out.apb_write(rg.IRQ_STATUS, rs.IRQ_ALL)
    runs = case.run_mbist(number, mbist_rect, program, weight=2)
    for index in members:
        operations = sum(mbist.march_cycles(program, geometry) for geometry in layout.values())
        rs.set_run_registers(case, index, runs[index], operations)
        case.read_signature(index)
        case.read_node(index, mbist.REG_STATUS, 2)
    case.out.wait_drain(8000)
    assert all(run.tested == 0 for run in cut.values())
    assert all(runs[index].tested == enables[index] for index in members)
    return case


def heavy_stream(case, tile_type, number):
    """A stream over one tile type; type 0 fails on many slots of every pattern."""
    grid = case.build.grid
    rect = pk.Rect(0, 0, grid - 1, grid - 1, tile_type)
    spec = case.make_stream(number, rect, patterns=HEAVY_PATTERNS, divisor=4, window=0, fails=0)
    if tile_type != 0:
        return spec

    # Flip expected bits on the chosen slots of every pattern
    shift = spec.shift_count
    for pattern in range(HEAVY_PATTERNS):
        slots = sorted(case.rng.choice(shift, size=HEAVY_FAIL_SLOTS, replace=False))
        for slot in slots:
            position = pattern * shift + int(slot)
            mask = (spec.records[position] >> 16) & 0xFF
            assert mask
            flip = (int(case.rng.integers(1, 256)) & mask) or (mask & -mask)
            spec.records[position] ^= flip << 8
    return spec


def heavy_fail_case(build):
    case = start_case(build, "heavy_fail",
                      "one tile type failing on most slots of every pattern with no fail limit, beside three streaming types",
                      1934, 800000, tile_types=four_types(build))
    case.configure_nodes(case.everything(), fail_limit=0xFFFF, offset=4, multicast=True)
    case.out.wait_drain(4000)

    # Egress throttled first, so that fail entries are dropped, then open as in the large case
    for round_number, throttled in enumerate((True, False)):
        specs = [heavy_stream(case, tile_type, 1 + 4 * round_number + tile_type)
                 for tile_type in range(4)]
        results = {}
        for spec in specs:
            _, results[spec.number] = case.expect_stream(spec)
            case.expect_fails(spec, results[spec.number], cf.EGRESS_MAY_DROP)
        assert all(len(result.fails) == HEAVY_PATTERNS * HEAVY_FAIL_SLOTS
                   for result in results[specs[0].number].values())
        if throttled:
            case.out.egress_ready(THROTTLE_HIGH, THROTTLE_LOW)
        queue_streams(case, specs)
        case.out.watch_budget(cf.ANY_STREAM, pk.EVENT_DONE, len(specs), DONE_TIMEOUT)
        case.out.egress_ready(1, 0)
        case.out.wait_drain(DONE_TIMEOUT)

        # Every fail entry left egress or was counted as dropped, on the failing stream only
        for spec in specs:
            check_window(case, spec, results[spec.number],
                         drops=None if spec is specs[0] else 0)
        case.out.check_drops(rg.ERR_EGRESS_DROP)
        if round_number == 0:
            case.out.check_drops(rg.stream_word(specs[0].number, rg.STREAM_EGRESS_DROPS))
        else:
            case.out.apb_read_save(rg.stream_word(specs[0].number, rg.STREAM_EGRESS_DROPS), 0)
    return case


CASES = {
    "egress_hold": egress_hold_case,
    "budget_one_pause": one_pause_case,
    "budget_release_pause": release_pause_case,
    "error_hold": error_hold_case,
    "heavy_fail": heavy_fail_case,
}

BUILD_LIST = {
    "egress_hold": ["small"],
    "budget_one_pause": ["small"],
    "budget_release_pause": ["small"],
    "error_hold": ["small"],
    "heavy_fail": ["small"],
}
