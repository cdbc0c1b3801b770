# Run-time budget, harvesting and continuity cases

import casefile as cf
import mbist
import network as nw
import packets as pk
import redundancy as ra
import registers as rg
import repair_cases as rc
from scenario import Scenario

WEIGHT_ACC_LO = 0x0030
STATUS_BUDGET_PENDING = 1 << 1
STATUS_STREAM_FLAGGED = 1 << 3
STATE_FLAGGED = 1 << 9
AGE_LIMIT = 0x0020
STATE_MASK = 0x7
STATE_ADMITTED = 2
STATE_PAUSING = 3
STATE_PAUSED = 4
STREAM_PAUSED_CYCLES = 4
FULL_BUDGET = 0xFFFF
GROUPS = 64
IRQ_BUDGET_REACHED = 1 << 5
MESH_WIDTH = {"large": 8, "small": 4}
LEAD_BITS = 448
HOP_CYCLES = 3
FAIL_ENTRY_FLITS = 3
DONE_FLITS = 6
SWEEP_GAPS = (632, 633, 383, 476, 354)
CONTINUITY_LIMIT_PPM = 30000
UTILIZATION_FLOOR_PERMILLE = 900
UTILIZATION_BUDGET = 48
MIX_SEEDS = tuple(range(1, 33))
MIX_WORDS = (9, 24)
MIX_GROUP_WEIGHTS = (4, 24)
# Rectangles of one to four tiles, as (width, height)
MIX_SHAPES = {1: [(1, 1)], 2: [(1, 2), (2, 1)], 3: [(1, 3), (3, 1)], 4: [(1, 4), (4, 1), (2, 2)]}


def four_types(build):
    # Four types in bands of columns, as the mixed-type cases use
    return [(build.coords(index)[0] + build.coords(index)[1] // 2) % 4 for index in range(build.tiles)]


def rect_weight(case, spec):
    return case.chip.stream_weight(spec)


def expect_harvested_stream(case, spec, harvested):
    """Expectations of a stream whose set holds harvested tiles, which see nothing."""
    sequence = case.next_sequence
    case.next_sequence += 1
    case.out.expect_sequence(sequence, spec.scan_in(), spec.divisor, spec.shift_count,
                             spec.capture_window)
    results = {}
    for index in case.chip.members(spec.rect):
        if index in harvested:
            case.out.tile_mode(index, cf.TILE_IDLE)
            continue
        case.out.expect_tile_scan(index, [sequence])
        case.out.expect_capture(index, case.capture_offset[index], spec.windows)
        results[index] = case.chip.run_stream(index, spec, case.fail_limit[index])
    case.out.expect_egress(pk.stream_event(spec.number, pk.EVENT_ADMITTED))
    case.out.expect_egress(pk.stream_event(spec.number, pk.EVENT_DONE))
    case.out.expect_credits(spec.number, len(spec.data_packets()))
    return sequence, results


def check_counts(case, spec, results, active_tiles):
    """Stream window after done, with the shift slots of the active tiles only."""
    packets = spec.data_packets()
    word = lambda index: rg.stream_word(spec.number, index)
    case.out.apb_read(word(rg.STREAM_STATE), rg.STATE_DONE | rg.STATE_CLOSED | rg.STATE_END_SENT,
                      0x01FF01FF)
    case.out.apb_read(word(rg.STREAM_PACKETS), len(packets))
    case.out.apb_read(word(rg.STREAM_SHIFT_SLOTS), len(spec.records) * active_tiles)
    case.out.apb_read(word(rg.STREAM_LOST), 0)
    case.out.apb_read(word(rg.STREAM_FAILS), sum(result.failing_slots for result in results.values()))
    case.out.apb_read(word(rg.STREAM_OVERFLOWS), sum(result.overflows for result in results.values()))
    case.out.apb_read(word(rg.STREAM_EGRESS_DROPS), 0)
    case.out.apb_read(word(rg.STREAM_CAPTURE_ERRORS), 0)
    case.out.apb_read(word(rg.STREAM_WEIGHT), case.chip.stream_weight(spec))


def queue_streams(case, specs, close=True):
    # Open every stream, then send their packets interleaved as credits come back
    for spec in specs:
        case.out.packet(spec.open_packet(), cf.PKT_OPEN | cf.PKT_QUEUE)
    lists = [spec.data_packets() for spec in specs]
    for position in range(max(len(packets) for packets in lists)):
        for packets in lists:
            if position < len(packets):
                case.out.packet(packets[position], cf.PKT_QUEUE)
    if close:
        close_streams(case, specs)


def close_streams(case, specs):
    for spec in specs:
        case.out.packet(spec.close_packet(), cf.PKT_QUEUE)


def expect_pause_pair(case, number):
    case.out.expect_egress(pk.stream_event(number, pk.EVENT_PAUSED))
    case.out.expect_egress(pk.stream_event(number, pk.EVENT_RESUMED))
    case.out.expect_order(number, pk.EVENT_ADMITTED, number, pk.EVENT_PAUSED)
    case.out.expect_order(number, pk.EVENT_PAUSED, number, pk.EVENT_RESUMED)
    case.out.expect_order(number, pk.EVENT_RESUMED, number, pk.EVENT_DONE)


def check_paused(case, number, live, admitted):
    case.out.apb_read(rg.stream_word(number, rg.STREAM_STATE), STATE_PAUSED, STATE_MASK)
    case.out.apb_read(rg.LIVE_BUDGET, live, 0xFFFF)
    case.out.apb_read(rg.ADMITTED_WEIGHT, admitted, 0xFFFF)
    case.out.apb_read(rg.PAUSING_WEIGHT, 0, 0xFFFF)
    case.out.apb_read(rg.STATUS, 0, STATUS_BUDGET_PENDING)


def pause_case(build):
    grid = build.grid
    case = Scenario(f"budget_pause_{build.name}", build, [0] * build.tiles,
                    "budget lowered mid-pattern with three streams admitted, then raised",
                    1901, 400000)
    case.boot()
    case.finish_boot(check_table=False)
    case.budget(FULL_BUDGET)
    case.configure_nodes(case.everything(), fail_limit=16, offset=4, multicast=True)
    case.out.wait_drain(4000)

    # Three disjoint sets, the youngest farthest from the port
    half = grid // 2
    oldest = case.make_stream(20, pk.Rect(0, 0, half - 1, 1, pk.TYPE_ANY), patterns=14,
                              divisor=4, window=64, weight=2, fails=3)
    middle = case.make_stream(21, pk.Rect(half, 0, grid - 1, 1, pk.TYPE_ANY), patterns=12,
                              divisor=5, window=64, weight=3, fails=3)
    youngest = case.make_stream(22, pk.Rect(0, grid - 2, grid - 1, grid - 1, pk.TYPE_ANY),
                                patterns=10, divisor=6, window=64, weight=1, fails=3)
    specs = [oldest, middle, youngest]
    weights = [rect_weight(case, spec) for spec in specs]
    sequences = {}
    for spec in specs:
        sequence, results = case.expect_stream(spec)
        case.expect_fails(spec, results)
        sequences[spec.number] = (sequence, results)
    for spec in (middle, youngest):
        expect_pause_pair(case, spec.number)
    case.out.expect_order(middle.number, pk.EVENT_RESUMED, youngest.number, pk.EVENT_RESUMED)

    # Lower the budget under all three while every stream is mid-pattern
    queue_streams(case, specs)
    case.out.idle(700)
    case.budget(weights[0] + weights[1])
    case.out.watch_budget(youngest.number, pk.EVENT_PAUSED, 1, 20000)
    check_paused(case, youngest.number, weights[0] + weights[1], weights[0] + weights[1])
    case.out.apb_read(rg.stream_word(middle.number, rg.STREAM_STATE), STATE_ADMITTED,
                      STATE_MASK)

    # A second decrease pauses the next youngest
    case.budget(weights[0])
    case.out.watch_budget(middle.number, pk.EVENT_PAUSED, 1, 20000)
    check_paused(case, middle.number, weights[0], weights[0])
    case.out.idle(400)
    case.out.apb_read(rg.stream_word(youngest.number, rg.STREAM_STATE), STATE_PAUSED, STATE_MASK)

    # Raise the budget; the older paused stream resumes first
    case.budget(FULL_BUDGET)
    case.out.watch_budget(youngest.number, pk.EVENT_RESUMED, 1, 20000)
    case.out.wait_drain(sum(case.stream_cycles(spec) for spec in specs))
    for spec in specs:
        sequence, results = sequences[spec.number]
        check_counts(case, spec, results, len(case.chip.members(spec.rect)))
    case.out.check_lost(sequences[oldest.number][0], 10000)
    return case


def hop_count(build, index):
    """Hops from router (0,0) to the router of a tile, with G / mesh width tiles per router side."""
    side = build.grid // MESH_WIDTH[build.name]
    tx, ty = build.coords(index)
    return tx // side + ty // side


def drain_cycles(spec):
    """Records a node may still hold at a pause (two packets of payload) and their windows."""
    records = -(-LEAD_BITS // spec.record_bits)
    windows = -(-records // spec.shift_count) if spec.shift_count and spec.capture_window else 0
    return records * spec.divisor + windows * spec.capture_window


def decrease_bound(build, chip, specs):
    """The stream control chapter's bound without its response term B."""
    streams = len(specs)
    tiles = [index for spec in specs for index in chip.members(spec.rect)]
    hops = max(hop_count(build, index) for index in tiles)
    choice = 4 + streams
    link_wait = 40 + 2 * streams
    drain = max(drain_cycles(spec) for spec in specs)
    return choice + link_wait + HOP_CYCLES * hops + drain + HOP_CYCLES * hops + len(tiles) + 4


def fail_entry_limit(case, spec):
    """Fail entries that the nodes of a stream can log, at most FAIL_LIMIT and one per record slot."""
    if spec.fmt != pk.FORMAT_COMPARE or not spec.compare:
        return 0
    words = pk.pack_records(spec.records, spec.record_bits, spec.fill)
    slots = 32 * len(words) // spec.record_bits
    return sum(min(case.fail_limit[index], slots) for index in case.chip.members(spec.rect))


def response_bound(case, open_specs, closed_specs=(), register_flits=0):
    """The chapter's term B in flits, from the streams open at the write and the closed ones."""
    entries = sum(fail_entry_limit(case, spec) for spec in open_specs)
    done = sum(len(case.chip.members(spec.rect)) for spec in closed_specs)
    return FAIL_ENTRY_FLITS * entries + DONE_FLITS * done + register_flits


def decrease_case(build, name="budget_decrease", fails=3):
    grid = build.grid
    text = ("the cycles from a lower budget target to the live budget taking it, against the bound"
            + ("" if fails else ", without fail entries"))
    case = Scenario(f"{name}_{build.name}", build, [0] * build.tiles, text, 1910, 600000)
    case.boot()
    case.finish_boot(check_table=False)
    case.budget(FULL_BUDGET)

    # Give the fail limit the failing slots of each tile, which keeps the response term small
    case.configure_nodes(case.everything(), fail_limit=fails, offset=4, multicast=True)
    case.out.wait_drain(4000)

    # Four bands of rows, the slowest and youngest farthest from the port
    quarter = grid // 4
    bands = [(0, quarter // 2 - 1), (quarter // 2, quarter + quarter // 2 - 1),
             (quarter + quarter // 2, 3 * quarter - 1), (3 * quarter, grid - 1)]
    setup = [(4, 40, 4), (6, 30, 1), (9, 20, 1), (16, 12, 1)]
    specs = []
    for number, ((low, high), (divisor, patterns, weight)) in enumerate(zip(bands, setup)):
        rect = pk.Rect(0, low, grid - 1, high, pk.TYPE_ANY)
        specs.append(case.make_stream(60 + number, rect, patterns=patterns, divisor=divisor,
                                      window=64, weight=weight, fails=fails))
    oldest, second, third, slowest = specs
    weights = [rect_weight(case, spec) for spec in specs]

    # Every paused stream fits the lowered target on its own, so none is flagged
    first_target = sum(weights[:3])
    second_target = weights[0]
    assert all(weight <= second_target for weight in weights[1:])

    # Bound the responses from the settings. Every stream is open at each write and none is
    # closed until the last one, and no register packet is sent meanwhile.
    responses = response_bound(case, specs)
    first_bound = decrease_bound(build, case.chip, [slowest]) + responses
    second_bound = decrease_bound(build, case.chip, [second, third, slowest]) + responses

    # Whole groups fail in one slot, so egress may drop entries even with TREADY high
    results = {}
    for spec in specs:
        sequence, stream_results = case.expect_stream(spec)
        case.expect_fails(spec, stream_results, cf.EGRESS_MAY_DROP)
        results[spec.number] = stream_results
    for _ in range(len(SWEEP_GAPS) + 1):
        expect_pause_pair(case, slowest.number)
    for spec in (second, third):
        expect_pause_pair(case, spec.number)
    case.out.expect_order(second.number, pk.EVENT_RESUMED, third.number, pk.EVENT_RESUMED)
    case.out.expect_order(third.number, pk.EVENT_RESUMED, slowest.number, pk.EVENT_RESUMED)

    # Lower the target under the slowest stream alone, mid-pattern, at spread times. With fail
    # entries the first write falls while the third stream's groups log theirs.
    queue_streams(case, specs, close=False)
    case.out.idle(600)
    for gap in SWEEP_GAPS:
        case.out.idle(gap)
        case.out.measure_irq(rg.BUDGET, first_target, first_bound, 4 * first_bound,
                             IRQ_BUDGET_REACHED)
        case.out.apb_read(rg.stream_word(slowest.number, rg.STREAM_STATE), STATE_PAUSED,
                          STATE_MASK)
        case.out.apb_read(rg.stream_word(third.number, rg.STREAM_STATE), STATE_ADMITTED,
                          STATE_MASK)
        case.out.apb_read(rg.LIVE_BUDGET, first_target, 0xFFFF)
        case.out.apb_read(rg.STATUS, 0, STATUS_BUDGET_PENDING)
        case.out.idle(100)
        case.budget(FULL_BUDGET)
        case.out.apb_poll(rg.stream_word(slowest.number, rg.STREAM_STATE), STATE_MASK,
                          STATE_ADMITTED, 4000)

    # Lower it under the three youngest streams
    case.out.idle(600)
    case.out.measure_irq(rg.BUDGET, second_target, second_bound, 4 * second_bound,
                         IRQ_BUDGET_REACHED)
    for spec in (second, third, slowest):
        case.out.apb_read(rg.stream_word(spec.number, rg.STREAM_STATE), STATE_PAUSED, STATE_MASK)
    check_paused(case, slowest.number, second_target, second_target)

    # Close the streams only now, so that no done response falls in a measured window
    close_streams(case, specs)

    # Raise it again; the paused streams resume oldest first and every stream finishes
    case.out.idle(200)
    case.budget(FULL_BUDGET)
    case.out.watch_budget(cf.ANY_STREAM, pk.EVENT_DONE, len(specs), 60000)
    case.out.wait_drain(sum(case.stream_cycles(spec) for spec in specs))
    for spec in specs:
        check_stats_with_drops(case, spec, results[spec.number])
    case.out.check_drops(rg.ERR_EGRESS_DROP)
    return case


def check_stats_with_drops(case, spec, results):
    """Stream window after done, leaving the stream's egress drops to the global count."""
    members = case.chip.members(spec.rect)
    packets = spec.data_packets()
    word = lambda index: rg.stream_word(spec.number, index)
    case.out.apb_read(word(rg.STREAM_STATE), rg.STATE_DONE | rg.STATE_CLOSED | rg.STATE_END_SENT,
                      0x01FF01FF)
    case.out.apb_read(word(rg.STREAM_PACKETS), len(packets))
    case.out.apb_read_diff(word(rg.STREAM_SHIFT_SLOTS), word(rg.STREAM_LOST),
                           len(spec.records) * len(members))
    case.out.apb_read(word(rg.STREAM_FAILS), sum(result.failing_slots for result in results.values()))
    case.out.apb_read(word(rg.STREAM_OVERFLOWS), sum(result.overflows for result in results.values()))
    case.out.apb_read(word(rg.STREAM_CAPTURE_ERRORS), 0)
    case.out.apb_read(word(rg.STREAM_WEIGHT), case.chip.stream_weight(spec))


def harvest_case(build):
    grid = build.grid
    case = Scenario(f"budget_harvest_{build.name}", build, [0] * build.tiles,
                    "a harvested tile inside a multicast rectangle", 1902, 400000)
    case.boot()
    case.finish_boot(check_table=False)
    case.budget(FULL_BUDGET)
    rect = pk.Rect(1, 1, min(grid - 1, 4), min(grid - 1, 3), pk.TYPE_ANY)
    case.configure_nodes(case.everything(), fail_limit=16, offset=4, multicast=True)

    # Harvest one tile in the node and in the tile table
    harvested = build.index(2, 2)
    case.write_node(harvested, nw.NODE_CONTROL, [1], ack=True)
    case.out.apb_write(rg.TILE_WINDOW + 4 * harvested, rg.TILE_HARVESTED)
    case.out.wait_drain(4000)
    case.out.apb_read(rg.TILE_WINDOW + 4 * harvested, rg.tile_entry(0, True), rg.TILE_ENTRY_MASK)

    spec = case.make_stream(9, rect, patterns=4, divisor=4, window=64, weight=2, fails=6)
    sequence, results = expect_harvested_stream(case, spec, {harvested})
    case.expect_fails(spec, results)
    case.send_stream(spec)
    case.out.wait_drain(case.stream_cycles(spec))
    case.out.tile_mode(harvested, cf.TILE_CHECKED)
    check_counts(case, spec, results, len(case.chip.members(rect)) - 1)

    # The harvested node counted nothing
    case.read_node(harvested, nw.NODE_SHIFT_SLOTS, 4)
    case.read_node(harvested, nw.NODE_CAPTURE_ERRORS, 2)
    case.out.wait_drain(4000)
    return case


def end_out_case(build):
    grid = build.grid
    case = Scenario(f"budget_end_out_{build.name}", build, [0] * build.tiles,
                    "a decrease after a scan stream's end marker left: no pause, charged until done",
                    1903, 400000)
    case.boot()
    case.finish_boot(check_table=False)
    case.budget(FULL_BUDGET)
    case.configure_nodes(case.everything(), fail_limit=16, offset=4, multicast=True)
    case.out.wait_drain(4000)
    spec = case.make_stream(30, pk.Rect(0, 0, grid - 1, 1, pk.TYPE_ANY), patterns=8, divisor=8,
                            window=64, weight=1, fails=2)
    weight = rect_weight(case, spec)
    sequence, results = case.expect_stream(spec)
    case.expect_fails(spec, results)
    queue_streams(case, [spec])

    # Wait for the end marker, then lower the budget below the stream
    case.out.apb_poll(rg.stream_word(spec.number, rg.STREAM_STATE), rg.STATE_END_SENT,
                      rg.STATE_END_SENT, 40000)
    case.budget(weight - 1)
    case.out.idle(8)
    case.out.apb_read(rg.PAUSING_WEIGHT, 0, 0xFFFF)
    case.out.apb_read(rg.ADMITTED_WEIGHT, weight, 0xFFFF)
    case.out.apb_read(rg.LIVE_BUDGET, FULL_BUDGET, 0xFFFF)
    case.out.apb_read(rg.STATUS, STATUS_BUDGET_PENDING, STATUS_BUDGET_PENDING)
    case.out.watch_budget(spec.number, pk.EVENT_DONE, 1, case.stream_cycles(spec))
    case.out.wait_drain(case.stream_cycles(spec))
    case.out.apb_read(rg.LIVE_BUDGET, weight - 1, 0xFFFF)
    case.out.apb_read(rg.STATUS, 0, STATUS_BUDGET_PENDING)
    check_counts(case, spec, results, len(case.chip.members(spec.rect)))
    case.out.apb_read(rg.stream_word(spec.number, STREAM_PAUSED_CYCLES), 0)
    return case


def reset_pausing_case(build):
    grid = build.grid
    case = Scenario(f"budget_reset_{build.name}", build, [0] * build.tiles,
                    "a core reset while a stream is pausing, then an OPEN in the first cycle after it",
                    1904, 400000)
    case.boot()
    case.finish_boot(check_table=False)
    case.budget(FULL_BUDGET)
    case.configure_nodes(case.everything(), fail_limit=16, offset=4, multicast=True)
    case.out.wait_drain(4000)
    lower = pk.Rect(0, 0, grid - 1, 1, pk.TYPE_ANY)
    upper = pk.Rect(0, 2, grid - 1, grid - 1, pk.TYPE_ANY)
    first = case.make_stream(1, lower, patterns=20, divisor=4, window=64, fails=0)
    second = case.make_stream(2, upper, patterns=20, divisor=6, window=64, fails=0)
    case.expect_stream(first)
    case.expect_stream(second)

    # Send only what the first credits cover, so no packet is on its way at the reset
    for spec in (first, second):
        case.out.packet(spec.open_packet(), cf.PKT_OPEN)
    for spec in (first, second):
        for packet in spec.data_packets()[:nw.START_CREDITS]:
            case.out.packet(packet, cf.PKT_WAIT_CREDIT)
    case.out.idle(100)
    case.budget(rect_weight(case, first))
    case.out.idle(4)
    case.out.apb_read(rg.PAUSING_WEIGHT, rect_weight(case, second), 0xFFFF)
    case.out.apb_read(rg.stream_word(second.number, rg.STREAM_STATE), STATE_PAUSING, STATE_MASK)
    case.out.abandon()

    # Reset with the pause marker on its way, and open on the paused tiles at once
    spec = case.make_stream(2, upper, patterns=3, divisor=4, window=64, fails=2)
    case.boot()
    sequence, results = case.expect_stream(spec)
    case.expect_fails(spec, results)
    case.out.packet(spec.open_packet(), cf.PKT_OPEN | cf.PKT_RESET_EDGE)
    for packet in spec.data_packets():
        case.out.packet(packet, cf.PKT_WAIT_CREDIT)
    case.out.packet(spec.close_packet())
    case.finish_boot(check_table=False)
    case.out.wait_drain(case.stream_cycles(spec))
    case.check_stream_stats(spec, results)
    case.out.apb_read(rg.BUDGET, FULL_BUDGET)
    case.out.apb_read(rg.LIVE_BUDGET, FULL_BUDGET, 0xFFFF)
    case.out.apb_read(rg.PAUSING_WEIGHT, 0, 0xFFFF)
    case.out.apb_read(rg.stream_word(first.number, rg.STREAM_STATE), 0, STATE_MASK)
    return case


def aged_paused_case(build):
    case = Scenario(f"budget_aged_{build.name}", build, [0] * build.tiles,
                    "an aged stream needing tiles of a younger paused stream",
                    1908, 400000)
    case.boot()
    case.finish_boot(check_table=False)
    case.budget(FULL_BUDGET)
    case.out.apb_write(AGE_LIMIT, 1)
    case.configure_nodes(case.everything(), fail_limit=16, offset=4, multicast=True)
    case.out.wait_drain(4000)

    # The aged stream overlaps the oldest stream and the younger one that will pause
    oldest = case.make_stream(40, pk.Rect(0, 0, 3, 0, pk.TYPE_ANY), patterns=2, divisor=4,
                              window=64, fails=2)
    aged = case.make_stream(41, pk.Rect(0, 0, 1, 2, pk.TYPE_ANY), patterns=2, divisor=4,
                            window=64, fails=2)
    paused = case.make_stream(42, pk.Rect(0, 2, 3, 2, pk.TYPE_ANY), patterns=10, divisor=8,
                              window=64, weight=3, fails=2)
    younger = case.make_stream(43, pk.Rect(0, 3, 3, 3, pk.TYPE_ANY), patterns=2, divisor=4,
                               window=64, fails=2)
    aged_weight = rect_weight(case, aged)
    assert rect_weight(case, younger) <= aged_weight < rect_weight(case, paused)
    sequences = {}
    for spec in (oldest, paused, aged, younger):
        sequence, results = case.expect_stream(spec)
        case.expect_fails(spec, results)
        sequences[spec.number] = (sequence, results)
    expect_pause_pair(case, paused.number)
    case.out.expect_order(oldest.number, pk.EVENT_DONE, aged.number, pk.EVENT_ADMITTED)
    case.out.expect_order(paused.number, pk.EVENT_PAUSED, younger.number, pk.EVENT_ADMITTED)
    case.out.expect_order(younger.number, pk.EVENT_DONE, paused.number, pk.EVENT_RESUMED)
    case.out.expect_order(paused.number, pk.EVENT_DONE, aged.number, pk.EVENT_ADMITTED)
    queue_streams(case, [oldest, aged, paused])
    case.out.watch_budget(oldest.number, pk.EVENT_DONE, 1, 20000)

    # Pause the younger stream; the aged one is flagged and lets a younger stream in
    case.budget(aged_weight)
    case.out.watch_budget(paused.number, pk.EVENT_PAUSED, 1, 20000)
    case.out.apb_read(rg.STATUS, STATUS_STREAM_FLAGGED, STATUS_STREAM_FLAGGED)
    case.out.apb_read(rg.stream_word(aged.number, rg.STREAM_STATE), STATE_FLAGGED | 1,
                      STATE_FLAGGED | STATE_MASK)
    queue_streams(case, [younger])
    case.out.watch_budget(younger.number, pk.EVENT_DONE, 1, 20000)

    # Raise the budget; the paused stream resumes before the aged one is admitted
    case.budget(FULL_BUDGET)
    case.out.watch_budget(aged.number, pk.EVENT_DONE, 1, 40000)
    case.out.wait_drain(sum(case.stream_cycles(spec) for spec in (oldest, aged, paused, younger)))
    for spec in (oldest, paused, aged, younger):
        sequence, results = sequences[spec.number]
        check_counts(case, spec, results, len(case.chip.members(spec.rect)))
    case.out.apb_read(rg.STATUS, 0, STATUS_STREAM_FLAGGED)
    return case


def mbist_pause_case(build, paused=True):
    name = "budget_mbist_pause" if paused else "budget_mbist_unpaused"
    text = ("an MBIST stream paused with a finished and a harvested tile, then resumed" if paused
            else "the same MBIST stream as the pause case, run without a pause")
    case = rc.RepairScenario(f"{name}_{build.name}", build, [0] * build.tiles, text, 1909, 600000)
    case.boot_fields({})
    case.finish_boot(check_table=False)
    case.budget(FULL_BUDGET)
    rect = pk.Rect(0, 0, 3, 0, pk.TYPE_ANY)
    members = case.chip.members(rect)
    finished, harvested, running = members[0], members[1], members[2:]

    # One small memory on the tile that finishes early, larger faulty ones on the others
    enables = {}
    for index in members:
        if index in running:
            geometry = mbist.Geometry(16, 2, 96)
            faults = [mbist.Fault(mbist.CELL, int(case.rng.integers(0, 96)),
                                  int(case.rng.integers(0, 4)), int(case.rng.integers(0, 16)),
                                  int(case.rng.integers(0, 2))) for _ in range(2)]
        else:
            geometry = mbist.Geometry(8, 0, 4)
            faults = []
        case.configure_memories(index, {0: (geometry, faults)})
        enables[index] = 1
    case.set_enables(enables)
    program = mbist.march_c_minus(mbist.CHECKERBOARD)
    case.write_program(rect, program, enables)
    case.write_node(harvested, nw.NODE_CONTROL, [1], ack=True)
    case.out.apb_write(rg.TILE_WINDOW + 4 * harvested, rg.TILE_HARVESTED)
    case.out.wait_drain(8000)

    # Model runs of the tiles that test, the harvested one held idle
    number = 50
    runs = {}
    for index in members:
        if index == harvested:
            case.out.tile_mode(index, cf.TILE_IDLE)
            continue
        run = ra.run_tile(case.memories[index], program, enables[index], case.chains[index])
        runs[index] = run
        for offset, word in enumerate(run.signature_words()):
            case.chip.registers[index][mbist.REG_SIGNATURE + offset] = word
        case.out.expect_readback(index, rc.READBACK_SHIFTS)
    weight = len(runs)
    case.out.expect_egress(pk.stream_event(number, pk.EVENT_ADMITTED))
    case.out.expect_egress(pk.stream_event(number, pk.EVENT_DONE))
    if paused:
        expect_pause_pair(case, number)

    # Lower the budget once the small memory is done and the others are mid-march
    case.out.packet(pk.open_command(number, rect, mode=pk.MODE_MBIST, weight=1, capture_window=0,
                                    shift_count=0), cf.PKT_OPEN)
    case.out.packet(pk.close_command(number, rect))
    case.out.idle(1500)
    if paused:
        case.budget(weight - 1)
        case.out.watch_budget(number, pk.EVENT_PAUSED, 1, 20000)
        check_paused(case, number, weight - 1, 0)
        case.out.idle(300)
        case.budget(FULL_BUDGET)
        case.out.watch_budget(number, pk.EVENT_RESUMED, 1, 20000)
    case.out.wait_drain(40000)
    case.out.tile_mode(harvested, cf.TILE_CHECKED)

    # Done counts and signatures as in an unpaused run, zeros from the harvested tile
    done = [sum(run.done_words()[word] for run in runs.values()) for word in range(5)]
    word = lambda index: rg.stream_word(number, index)
    case.out.apb_read(word(rg.STREAM_STATE), rg.STATE_DONE | rg.STATE_CLOSED | rg.STATE_END_SENT,
                      0x01FF01FF)
    case.out.apb_read(word(rg.STREAM_SHIFT_SLOTS), done[0])
    case.out.apb_read(word(rg.STREAM_FAILS), done[2])
    case.out.apb_read(word(rg.STREAM_OVERFLOWS), done[3])
    case.out.apb_read(word(rg.STREAM_WEIGHT), weight)
    for index in members:
        case.read_signature(index)
    case.out.wait_drain(8000)
    return case


def utilization_case(build):
    grid = build.grid
    case = Scenario(f"budget_utilization_{build.name}", build, four_types(build),
                    "64 queued groups of mixed weights and tile sets, average admitted weight",
                    1905, 600000)
    case.boot()
    case.finish_boot(check_table=False)
    budget = UTILIZATION_BUDGET
    case.budget(budget)
    case.out.wait_drain(4000)

    # Random rectangles and weights, each group fitting the budget on its own
    specs = []
    for number in range(GROUPS):
        while True:
            width = int(case.rng.integers(1, 5))
            height = int(case.rng.integers(1, 4))
            tx0 = int(case.rng.integers(0, grid - width + 1))
            ty0 = int(case.rng.integers(0, grid - height + 1))
            tile_type = pk.TYPE_ANY if case.rng.random() < 0.75 else int(case.rng.integers(0, 4))
            rect = pk.Rect(tx0, ty0, tx0 + width - 1, ty0 + height - 1, tile_type)
            per_tile = int(case.rng.integers(1, 5))
            tiles = len(case.chip.members(rect))
            if tiles and per_tile * tiles <= budget:
                break
        spec = case.make_stream(number, rect, patterns=int(case.rng.integers(2, 5)),
                                divisor=int(case.rng.integers(3, 9)), window=16, weight=per_tile,
                                fmt=pk.FORMAT_LOAD_ONLY)
        specs.append(spec)
    measure_utilization(case, specs, budget)
    return case


def measure_utilization(case, specs, budget):
    # Tile order depends on admission, so the tiles count strobes and the stream window is checked
    case.out.tile_mode(cf.ALL_TILES, cf.TILE_UNCHECKED)
    for spec in specs:
        case.out.expect_egress(pk.stream_event(spec.number, pk.EVENT_ADMITTED))
        case.out.expect_egress(pk.stream_event(spec.number, pk.EVENT_DONE))
        case.out.expect_credits(spec.number, len(spec.data_packets()))
    queue_streams(case, specs)
    case.out.watch_budget(cf.ANY_STREAM, pk.EVENT_ADMITTED, 1, 20000)
    case.out.apb_read_save(rg.CYCLE_LO, 0)
    case.out.apb_read_save(WEIGHT_ACC_LO, 1)
    case.out.watch_budget(cf.ANY_STREAM, pk.EVENT_ADMITTED, len(specs), 400000)
    case.out.apb_read_save(rg.CYCLE_LO, 2)
    case.out.apb_read_save(WEIGHT_ACC_LO, 3)
    case.out.check_utilization(0, 1, 2, 3, budget, UTILIZATION_FLOOR_PERMILLE)
    case.out.wait_drain(100000)
    case.out.tile_mode(cf.ALL_TILES, cf.TILE_CHECKED)
    for spec in specs:
        word = lambda index: rg.stream_word(spec.number, index)
        case.out.apb_read(word(rg.STREAM_STATE), rg.STATE_DONE, STATE_MASK)
        case.out.apb_read_diff(word(rg.STREAM_SHIFT_SLOTS), word(rg.STREAM_LOST),
                               len(spec.records) * len(case.chip.members(spec.rect)))
        case.out.apb_read(word(rg.STREAM_WEIGHT), case.chip.stream_weight(spec))


def mix_groups(case, words):
    # Draw the size, shape, place and weight of every group
    grid = case.build.grid
    low, high = MIX_GROUP_WEIGHTS
    specs = []
    for number in range(GROUPS):
        tiles = int(case.rng.integers(1, 5))
        shapes = MIX_SHAPES[tiles]
        width, height = shapes[int(case.rng.integers(0, len(shapes)))]
        tx0 = int(case.rng.integers(0, grid - width + 1))
        ty0 = int(case.rng.integers(0, grid - height + 1))
        rect = pk.Rect(tx0, ty0, tx0 + width - 1, ty0 + height - 1, pk.TYPE_ANY)
        per_tile = int(case.rng.integers(-(-low // tiles), high // tiles + 1))
        records = 4 * int(case.rng.integers(words[0], words[1] + 1))
        specs.append(case.make_stream(number, rect, patterns=1, shift_count=records, divisor=4,
                                      window=0, weight=per_tile, fmt=pk.FORMAT_LOAD_ONLY))
    return specs


def utilization_mix_case(build, seed, words=MIX_WORDS, age_limit=None):
    """Groups of one to four tiles at divisor 4, each with one pattern of whole load-only words."""
    case = Scenario(f"budget_utilization_mix_{seed}_{build.name}", build, [0] * build.tiles,
                    f"64 queued groups of one to four tiles, average admitted weight, seed {seed}",
                    1960 + seed, 600000)
    case.boot()
    case.finish_boot(check_table=False)
    case.budget(UTILIZATION_BUDGET)
    if age_limit is not None:
        case.out.apb_write(AGE_LIMIT, age_limit)
    case.out.wait_drain(4000)

    specs = mix_groups(case, words)
    measure_utilization(case, specs, UTILIZATION_BUDGET)
    return case


def continuity_case(build, name="continuity", heavy=False, window=0, patterns=4):
    case = Scenario(f"{name}_{build.name}", build, four_types(build),
                    "four tile types streaming at once at divisor 4, lost strobes measured",
                    1906, 400000)
    case.boot()
    case.finish_boot(check_table=False)
    case.budget(FULL_BUDGET)
    everything = case.everything()
    case.configure_nodes(everything, fail_limit=0xFFFF if heavy else 16, offset=4, multicast=True)
    case.out.wait_drain(4000)
    grid = build.grid
    specs = []
    for tile_type in range(4):
        rect = pk.Rect(0, 0, grid - 1, grid - 1, tile_type)
        fails = 40 if heavy and tile_type == 0 else 0
        specs.append(case.make_stream(tile_type + 1, rect, patterns=patterns, divisor=4,
                                      window=window, fails=fails))
    sequences = []
    for spec in specs:
        sequence, results = case.expect_stream(spec)
        case.expect_fails(spec, results, cf.EGRESS_MAY_DROP if heavy else 0)
        sequences.append(sequence)
    queue_streams(case, specs)
    case.out.wait_drain(sum(case.stream_cycles(spec) for spec in specs))
    for sequence in sequences:
        case.out.check_lost(sequence, CONTINUITY_LIMIT_PPM)
    for spec in specs:
        case.out.report_lost(rg.stream_word(spec.number, rg.STREAM_SHIFT_SLOTS),
                             rg.stream_word(spec.number, rg.STREAM_LOST), CONTINUITY_LIMIT_PPM)
    return case


def continuity_heavy_case(build):
    return continuity_case(build, "continuity_heavy", heavy=True)


def continuity_capture_case(build):
    return continuity_case(build, "continuity_capture", window=64)


def long_lost_strobe_case(build):
    case = Scenario(f"lost_strobe_long_{build.name}", build, [0] * build.tiles,
                    "one group of every tile at divisor 4 over 20 patterns, lost strobes measured",
                    1907, 400000)
    case.boot()
    case.finish_boot(check_table=False)
    case.budget(FULL_BUDGET)
    spec = case.make_stream(0, case.everything(), patterns=20, divisor=4, window=64, fails=0)
    sequence, results = case.expect_stream(spec)
    case.send_stream(spec)
    case.out.wait_drain(case.stream_cycles(spec))
    case.out.check_lost(sequence, 10000)
    case.out.report_lost(rg.stream_word(0, rg.STREAM_SHIFT_SLOTS), rg.stream_word(0, rg.STREAM_LOST),
                         10000)
    case.check_stream_stats(spec, results)
    return case


CASES = {
    "budget_pause": pause_case,
    "budget_harvest": harvest_case,
    "budget_decrease": decrease_case,
    "budget_decrease_quiet": lambda build: decrease_case(build, "budget_decrease_quiet", fails=0),
    "budget_end_out": end_out_case,
    "budget_reset": reset_pausing_case,
    "budget_aged": aged_paused_case,
    "budget_mbist_pause": mbist_pause_case,
    "budget_mbist_unpaused": lambda build: mbist_pause_case(build, paused=False),
    "budget_utilization": utilization_case,
    **{f"budget_utilization_mix_{seed}": lambda build, seed=seed: utilization_mix_case(build, seed)
       for seed in MIX_SEEDS},
    "continuity": continuity_case,
    "continuity_heavy": continuity_heavy_case,
    "continuity_capture": continuity_capture_case,
    "lost_strobe_long": long_lost_strobe_case,
}

BUILD_LIST = {
    "budget_pause": ["small", "large"],
    "budget_harvest": ["small", "large"],
    "budget_decrease": ["large"],
    "budget_decrease_quiet": ["large"],
    "budget_end_out": ["small"],
    "budget_reset": ["small"],
    "budget_aged": ["small"],
    "budget_mbist_pause": ["small"],
    "budget_mbist_unpaused": ["small"],
    "budget_utilization": ["large"],
    **{f"budget_utilization_mix_{seed}": ["large"] for seed in MIX_SEEDS},
    "continuity": ["large"],
    "continuity_heavy": ["large"],
    "continuity_capture": ["large"],
    "lost_strobe_long": ["large"],
}
