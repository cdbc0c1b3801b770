# Random mixed-traffic cases

import collections

import casefile as cf
import mbist
import network as nw
import packets as pk
import registers as rg
import repair_cases as rc
from tile import CHAIN_LENGTH

SEEDS = range(1, 9)
LARGE_SEEDS = range(1, 3)
FULL_BUDGET = 0xFFFF
STATE_MASK = 0x7
STATE_ADMITTED = 2
STATE_PAUSED = 4
CAPTURE_TIMEOUT = 48
BUDGET_STREAM_CYCLES = 5000
MIX_ROUNDS = 3
BAD_KINDS = ("early", "late", "long_read", "class", "coord", "rect", "read_tag", "ack_tag")
SCRATCH_TAG = 0x5C000000


class MixScenario(rc.RepairScenario):
    """A repair scenario that also keeps the ingress error counters and the stream numbers."""

    def __init__(self, name, build, seed):
        tile_types = [(build.coords(index)[0] + build.coords(index)[1] // 2) % 4
                      for index in range(build.tiles)]
        super().__init__(name, build, tile_types,
                         f"random mixed traffic, seed {seed}", 7000 + seed, 4000000)
        self.errors = {addr: 0 for addr in rg.ERROR_COUNTERS}
        self.stream_numbers = [int(value) for value in self.rng.permutation(self.build.streams)]
        self.drops_possible = False
        self.stats = collections.Counter()

    def number(self):
        value = self.stream_numbers.pop(0)
        self.stream_numbers.append(value)
        return value

    def chance(self, percent):
        return int(self.rng.integers(0, 100)) < percent

    def pick(self, low, high):
        return int(self.rng.integers(low, high + 1))


# Tile groups

def random_group(case):
    grid = case.build.grid
    kind = case.pick(0, 3)
    if kind == 0:
        tx0, ty0 = case.pick(0, grid - 1), case.pick(0, grid - 1)
        rect = pk.Rect(tx0, ty0, case.pick(tx0, grid - 1), case.pick(ty0, grid - 1), pk.TYPE_ANY)
    elif kind == 1:
        tx0, ty0 = case.pick(0, grid - 2), case.pick(0, grid - 2)
        rect = pk.Rect(tx0, ty0, case.pick(tx0, grid - 1), case.pick(ty0, grid - 1), case.pick(0, 3))
    elif kind == 2:
        rect = pk.Rect(0, 0, grid - 1, grid - 1, case.pick(0, 3))
    else:
        tx, ty = case.pick(0, grid - 1), case.pick(0, grid - 1)
        rect = pk.Rect(tx, ty, tx, ty, pk.TYPE_ANY)
    return rect, set(case.chip.members(rect))


def disjoint_groups(case, count, taken):
    groups = []
    for _ in range(40):
        if len(groups) == count:
            break
        rect, members = random_group(case)
        if members and not members & taken:
            groups.append(rect)
            taken |= members
    return groups


# Streams

def random_stream(case, number, rect, min_cycles=0):
    fmt = pk.FORMAT_LOAD_ONLY if case.chance(25) else pk.FORMAT_COMPARE
    compare = 0 if case.chance(15) else 1
    divisor = case.pick(2, 16)
    shift_count = CHAIN_LENGTH if case.chance(50) else case.pick(4, 60)
    window = 0 if case.chance(25) else case.pick(64, 120)
    pattern_cycles = shift_count * divisor + window
    patterns = max(case.pick(1, 4), -(-min_cycles // pattern_cycles))
    fails = case.pick(0, 14) if fmt == pk.FORMAT_COMPARE else 0
    sizes = None if case.chance(60) else [case.pick(1, 7) for _ in range(case.pick(1, 4))]
    case.stats["load_only" if fmt == pk.FORMAT_LOAD_ONLY else "compare_records"] += 1
    case.stats["compare_off" if not compare else "compare_on"] += 1
    case.stats["no_window" if not window else "window"] += 1
    case.stats[f"divisor_{divisor}"] += 1
    return case.make_stream(number, rect, patterns=patterns, shift_count=shift_count,
                            divisor=divisor, window=window, weight=case.pick(1, 4), fails=fails,
                            fmt=fmt, compare=compare, packet_sizes=sizes)


def stream_items(spec):
    items = [(spec.open_packet(), cf.PKT_OPEN | cf.PKT_QUEUE)]
    items += [(packet, cf.PKT_QUEUE) for packet in spec.data_packets()]
    items.append((spec.close_packet(), cf.PKT_QUEUE))
    return items


def interleave(case, lists):
    # Merge the lists at random, keeping the order within each
    lists = [list(items) for items in lists if items]
    merged = []
    while lists:
        choice = case.pick(0, len(lists) - 1)
        merged.append(lists[choice].pop(0))
        if not lists[choice]:
            lists.pop(choice)
    return merged


def check_window(case, spec, results):
    """Stream window after done; a stream's own drop word is left out while drops can happen."""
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
    if not case.drops_possible:
        case.out.apb_read(word(rg.STREAM_EGRESS_DROPS), 0)
    case.out.apb_read(word(rg.STREAM_CAPTURE_ERRORS), 0)
    case.out.apb_read(word(rg.STREAM_WEIGHT), case.chip.stream_weight(spec))


# Register traffic

class RegisterTraffic:
    """Node register packets of one round. A tile written in the round is not read in it,
    because unicast packets to one tile may arrive in any order."""

    def __init__(self, case, acknowledged):
        self.case = case
        self.acknowledged = acknowledged
        self.written = set()
        self.read = set()

    def item(self):
        case = self.case
        choice = case.pick(0, 3)
        if choice == 0:
            return self.multicast_write()
        if choice == 1:
            return self.unicast_write()
        return self.unicast_read()

    def fresh_tiles(self):
        return [index for index in range(self.case.build.tiles) if index not in self.written
                and index not in self.read]

    def multicast_write(self):
        case = self.case
        for _ in range(10):
            rect, members = random_group(case)
            if members and all(index not in self.written and index not in self.read
                               for index in members):
                value = SCRATCH_TAG | case.pick(0, 0xFFFFFF)
                case.chip.multicast_write(rect, nw.NODE_SCRATCH, [value])
                case.stats["multicast_write"] += 1
                self.written |= members
                return pk.multicast_write(rect, nw.NODE_SCRATCH, [value])
        return self.unicast_read()

    def unicast_write(self):
        case = self.case
        fresh = self.fresh_tiles()
        if not fresh:
            return self.unicast_read()
        index = fresh[case.pick(0, len(fresh) - 1)]
        tx, ty = case.coords(index)
        value = SCRATCH_TAG | case.pick(0, 0xFFFFFF)
        ack = self.acknowledged and case.chance(50)
        tag = case.next_tag() if ack else case.pick(0, 63)
        if ack:
            case.out.expect_egress(pk.write_ack(tx, ty, tag, nw.NODE_SCRATCH))
        case.stats["acknowledged_write" if ack else "unacknowledged_write"] += 1
        case.chip.write_register(index, nw.NODE_SCRATCH, value)
        self.written.add(index)
        return pk.unicast_write(tx, ty, nw.NODE_SCRATCH, [value], tag, ack)

    def unicast_read(self):
        case = self.case
        allowed = [index for index in range(case.build.tiles) if index not in self.written]
        if allowed and case.chance(70):
            index = allowed[case.pick(0, len(allowed) - 1)]
            self.read.add(index)
            addr = nw.NODE_SCRATCH
            count = 2 if case.chance(30) else 1
        else:
            # The ID register is never written, so any tile will do
            index = case.pick(0, case.build.tiles - 1)
            addr = nw.NODE_ID
            count = 1
        tx, ty = case.coords(index)
        tag = case.next_tag()
        words = [case.chip.read_register(index, addr + offset) for offset in range(count)]
        case.out.expect_egress(pk.read_data(tx, ty, tag, addr, words))
        case.stats["read"] += 1
        return pk.unicast_read(tx, ty, addr, count, tag)


def bad_packet(case, kind):
    """One malformed ingress packet as raw words, counted in the model."""
    grid = case.build.grid
    if kind == "coord" and grid == 16:
        # Coordinates are four bits wide, so the large build has none outside it
        kind = "rect"
    case.stats[f"bad_{kind}"] += 1
    tx, ty = case.pick(0, grid - 1), case.pick(0, grid - 1)
    if kind == "early":
        words = pk.unicast_write(tx, ty, nw.NODE_SCRATCH, [1, 2, 3]).words[:case.pick(1, 3)]
        case.errors[rg.ERR_BAD_LENGTH] += 1
    elif kind == "late":
        words = pk.unicast_write(tx, ty, nw.NODE_SCRATCH, [4]).words + [5] * case.pick(1, 3)
        case.errors[rg.ERR_BAD_LENGTH] += 1
    elif kind == "long_read":
        words = pk.unicast_read(tx, ty, nw.NODE_ID, 8, case.pick(0, 31)).words
        case.errors[rg.ERR_BAD_LENGTH] += 1
    elif kind == "class":
        pkt_class = (pk.CLASS_REPAIR, pk.CLASS_RESPONSE, pk.CLASS_SPARE)[case.pick(0, 2)]
        words = [pk.header(pkt_class, 1, pk.unicast_addressing(tx, ty, 0), 0), 0x12345678]
        case.errors[rg.ERR_BAD_CLASS] += 1
    elif kind == "coord":
        words = pk.unicast_read(grid + case.pick(0, 15 - grid), ty, nw.NODE_ID, 1, 1).words
        case.errors[rg.ERR_BAD_COORD] += 1
    elif kind == "rect":
        rect = pk.Rect(case.pick(1, grid - 1), 0, 0, grid - 1, pk.TYPE_ANY)
        words = pk.multicast_write(rect, nw.NODE_SCRATCH, [0x77]).words
        case.errors[rg.ERR_BAD_RECT] += 1
    elif kind == "read_tag":
        words = pk.unicast_read(tx, ty, nw.NODE_ID, 1, case.pick(32, 63)).words
        case.errors[rg.ERR_BAD_TAG] += 1
    else:
        words = pk.unicast_write(tx, ty, nw.NODE_SCRATCH, [0x7A], case.pick(32, 63), ack=True).words
        case.errors[rg.ERR_BAD_TAG] += 1
    return pk.Packet(words)


# TAP and APB traffic beside the ingress queue

def side_traffic(case, steps):
    chip_id = rg.ID_SMALL if case.build.name == "small" else rg.ID_LARGE
    for _ in range(steps):
        choice = case.pick(0, 5)
        case.stats[f"side_{choice}"] += 1
        if choice == 0:
            case.out.apb_read(rg.ID, chip_id)
        elif choice == 1:
            limit = case.pick(16, 255)
            case.out.apb_write(rg.AGE_LIMIT, limit)
            case.out.tap_reg(0, rg.AGE_LIMIT, expected=limit)
        elif choice == 2:
            limit = case.pick(16, 255)
            case.out.tap_reg(cf.TAP_REG_WRITE, rg.AGE_LIMIT, limit)
            case.out.apb_read(rg.AGE_LIMIT, limit)
        elif choice == 3:
            case.out.tap_reg(0, rg.ID, expected=chip_id)
        elif choice == 4:
            # Read a node ID through the TAP injection path
            index = case.pick(0, case.build.tiles - 1)
            tx, ty = case.coords(index)
            tag = case.next_tag()
            case.out.expect_egress(pk.read_data(tx, ty, tag, nw.NODE_ID,
                                                [case.chip.read_register(index, nw.NODE_ID)]))
            case.out.tap_inject(pk.unicast_read(tx, ty, nw.NODE_ID, 1, tag), cf.TAP_INJECT_ROOM)
        else:
            case.out.idle(case.pick(50, 800))
    case.out.tap_inject_status(0, 0, 0, 0, 0)


# Rounds

def configure_round(case):
    """Capture offsets, timeouts and fail limits, by multicast and acknowledged unicast writes."""
    everything = case.everything()
    case.configure_nodes(everything, fail_limit=case.pick(1, 16), offset=case.pick(0, 7),
                         timeout=CAPTURE_TIMEOUT, multicast=True)
    case.out.wait_drain(2000)
    for _ in range(case.pick(1, 4)):
        index = case.pick(0, case.build.tiles - 1)
        case.write_node(index, nw.NODE_CAPTURE_OFFSET,
                        [case.pick(0, 7), CAPTURE_TIMEOUT, case.pick(1, 40)], ack=True)
    case.out.wait_drain(8000)


def mbist_setup(case, rect):
    members = case.chip.members(rect)
    enables = {}
    for index in members:
        memories = sorted(int(m) for m in case.rng.choice(16, size=case.pick(1, 3), replace=False))
        layout = rc.mixed_layout(case.rng, memories, max_words=24)
        case.configure_memories(index, layout)
        enables[index] = sum(1 << memory for memory in layout)
    case.set_enables(enables)
    background = mbist.BACKGROUNDS[case.pick(0, len(mbist.BACKGROUNDS) - 1)]
    fast_row = case.chance(50)
    program = (mbist.march_c_minus if case.chance(50) else mbist.mats_plus)(background, fast_row)
    case.write_program(rect, program, enables)
    return program


def mbist_expect(case, number, rect, program, weight):
    runs = {}
    longest = 0
    for index in case.chip.members(rect):
        enable = case.control_enable[index]
        run = rc.ra.run_tile(case.memories[index], program, enable, case.chains[index])
        runs[index] = run
        for offset, word in enumerate(run.signature_words()):
            case.chip.registers[index][mbist.REG_SIGNATURE + offset] = word
        cycles = rc.READBACK_SHIFTS
        for memory, geometry in case.memories[index].geometries.items():
            if enable >> memory & 1:
                cycles += mbist.march_cycles(program, geometry) + rc.MEMORY_OVERHEAD
        longest = max(longest, cycles)
        case.out.expect_readback(index, rc.READBACK_SHIFTS)
    case.out.expect_egress(pk.stream_event(number, pk.EVENT_ADMITTED))
    case.out.expect_egress(pk.stream_event(number, pk.EVENT_DONE))
    opened = pk.open_command(number, rect, mode=pk.MODE_MBIST, weight=weight, capture_window=0,
                             shift_count=0)
    items = [(opened, cf.PKT_OPEN | cf.PKT_QUEUE), (pk.close_command(number, rect), cf.PKT_QUEUE)]
    return runs, items, 2 * longest


def mbist_check(case, number, runs, weight):
    done = [sum(run.done_words()[word] for run in runs.values()) for word in range(5)]
    word = lambda index: rg.stream_word(number, index)
    case.out.apb_read(word(rg.STREAM_STATE), rg.STATE_DONE | rg.STATE_CLOSED | rg.STATE_END_SENT,
                      0x01FF01FF)
    for position, name in enumerate((rg.STREAM_SHIFT_SLOTS, rg.STREAM_LOST, rg.STREAM_FAILS,
                                     rg.STREAM_OVERFLOWS, rg.STREAM_CAPTURE_ERRORS)):
        case.out.apb_read(word(name), done[position])
    case.out.apb_read(word(rg.STREAM_WEIGHT), weight * len(runs))
    for index in runs:
        case.read_signature(index)


def egress_pattern(case):
    """Egress TREADY for a round; returns whether fail entries may be dropped."""
    choice = case.pick(0, 3)
    if choice < 2:
        case.out.egress_ready(1, 0)
        return False
    if choice == 2:
        case.out.egress_ready(case.pick(1, 3), case.pick(1, 12))
    else:
        case.out.egress_ready(1, 0, case.pick(20, 80))
    return True


def choose_groups(case, with_mbist):
    """An MBIST set, disjoint scan groups, then groups that overlap only scan groups of the
    first kind and not each other, so that every tile sees its streams in OPEN order."""
    taken = set()
    mbist_rect = None
    if with_mbist:
        groups = disjoint_groups(case, 1, taken)
        mbist_rect = groups[0] if groups else None
    mbist_members = set(taken)
    first_rects = disjoint_groups(case, case.pick(1, 4), taken)
    first_members = taken - mbist_members
    second_rects = []
    second_taken = set()
    second_count = case.pick(0, 2)
    for _ in range(40):
        if len(second_rects) == second_count:
            break
        rect, members = random_group(case)
        if members & first_members and not members & (second_taken | mbist_members):
            second_rects.append(rect)
            second_taken |= members
    return mbist_rect, first_rects, second_rects


def mix_round(case, with_mbist):
    configure_round(case)
    mbist_rect, first_rects, second_rects = choose_groups(case, with_mbist)
    if mbist_rect is not None:
        program = mbist_setup(case, mbist_rect)
        case.out.wait_drain(8000)

    # Bad packets and data without a stream, alone on the port
    for _ in range(case.pick(0, 3)):
        kind = BAD_KINDS[case.pick(0, len(BAD_KINDS) - 1)]
        case.out.packet(bad_packet(case, kind), cf.PKT_NO_STALL)
    if case.chance(50):
        orphan = pk.make_packet(pk.CLASS_SCAN, case.everything().addressing(), case.number(),
                                [case.pick(0, 0xFFFFFFFF)])
        case.out.packet(orphan, cf.PKT_NO_STALL)
        case.errors[rg.ERR_NO_STREAM] += 1
        case.stats["no_stream"] += 1

    # In the large build a whole group logs in one slot, so entries may drop with TREADY high
    case.drops_possible = egress_pattern(case) or case.build.name == "large"
    case.stats["backpressure" if case.drops_possible else "egress_open"] += 1
    case.stats["overlapping"] += len(second_rects)
    case.stats["mbist"] += int(mbist_rect is not None)
    flags = cf.EGRESS_MAY_DROP if case.drops_possible else 0

    # Expectations in admission order; the later groups see the tile states the first leave
    streams = []
    first_specs = [random_stream(case, case.number(), rect) for rect in first_rects]
    for spec in first_specs:
        sequence, results = case.expect_stream(spec)
        case.expect_fails(spec, results, flags)
        streams.append((spec, results))
    second_specs = []
    for rect in second_rects:
        spec = random_stream(case, case.number(), rect)
        sequence, results = case.expect_stream(spec)
        case.expect_fails(spec, results, flags)
        streams.append((spec, results))
        second_specs.append(spec)
    mbist_items = []
    mbist_cycles = 0
    if mbist_rect is not None:
        mbist_number = case.number()
        mbist_weight = case.pick(1, 4)
        runs, mbist_items, mbist_cycles = mbist_expect(case, mbist_number, mbist_rect, program,
                                                       mbist_weight)

    # Opens of the disjoint groups and the MBIST stream come first, so that every later
    # group is queued behind the groups it overlaps
    first_lists = [stream_items(spec) for spec in first_specs]
    second_lists = [stream_items(spec) for spec in second_specs]
    registers = RegisterTraffic(case, not case.drops_possible)
    for items in first_lists:
        case.out.packet(*items.pop(0))
    if mbist_items:
        case.out.packet(*mbist_items.pop(0))
    for items in second_lists:
        case.out.packet(*items.pop(0))
    extra = []
    for _ in range(case.pick(2, 10)):
        extra.append([(registers.item(), cf.PKT_QUEUE)])
    for _ in range(case.pick(0, 4)):
        kind = BAD_KINDS[case.pick(0, len(BAD_KINDS) - 1)]
        extra.append([(bad_packet(case, kind), cf.PKT_QUEUE)])
    for packet, packet_flags in interleave(case, first_lists + second_lists + [mbist_items] + extra):
        case.out.packet(packet, packet_flags)

    side_traffic(case, case.pick(2, 6))
    timeout = sum(case.stream_cycles(spec) for spec, _ in streams) * 4 + mbist_cycles + 40000
    case.out.wait_drain(timeout)
    case.out.egress_ready(1, 0)

    # Order-free checks after the round
    for spec, results in streams:
        check_window(case, spec, results)
        case.stats["fail_entries"] += sum(len(result.fails) for result in results.values())
        case.stats["overflows"] += sum(result.overflows for result in results.values())
    if mbist_rect is not None:
        mbist_check(case, mbist_number, runs, mbist_weight)
    last = {}
    for spec, results in streams:
        for index in results:
            last[index] = results[index]
    for index in sorted(last)[:case.pick(1, 4)]:
        case.read_node(index, nw.NODE_FAILING_SLOTS, 4)
    case.out.wait_drain(20000)
    check_counters(case)


def budget_round(case):
    """Disjoint long streams, the budget lowered under the youngest and raised again."""
    configure_round(case)
    case.drops_possible = case.build.name == "large"
    flags = cf.EGRESS_MAY_DROP if case.drops_possible else 0
    case.out.egress_ready(1, 0)
    taken = set()
    rects = disjoint_groups(case, case.pick(2, 4), taken)
    if len(rects) < 2:
        rects = [pk.Rect(0, 0, case.build.grid - 1, 1, pk.TYPE_ANY),
                 pk.Rect(0, 2, case.build.grid - 1, case.build.grid - 1, pk.TYPE_ANY)]
    specs = [random_stream(case, case.number(), rect, BUDGET_STREAM_CYCLES) for rect in rects]
    weights = [case.chip.stream_weight(spec) for spec in specs]
    kept = case.pick(1, len(specs) - 1)
    target = sum(weights[:kept])
    paused = specs[kept:]
    case.stats["paused"] += len(paused)
    streams = []
    for spec in specs:
        sequence, results = case.expect_stream(spec)
        case.expect_fails(spec, results, flags)
        streams.append((spec, results))
    for spec in paused:
        case.out.expect_egress(pk.stream_event(spec.number, pk.EVENT_PAUSED))
        case.out.expect_egress(pk.stream_event(spec.number, pk.EVENT_RESUMED))
        case.out.expect_order(spec.number, pk.EVENT_ADMITTED, spec.number, pk.EVENT_PAUSED)
        case.out.expect_order(spec.number, pk.EVENT_PAUSED, spec.number, pk.EVENT_RESUMED)
        case.out.expect_order(spec.number, pk.EVENT_RESUMED, spec.number, pk.EVENT_DONE)
    for older, younger in zip(paused, paused[1:]):
        case.out.expect_order(older.number, pk.EVENT_RESUMED, younger.number, pk.EVENT_RESUMED)

    # Opens first, then the data interleaved with register reads
    lists = [stream_items(spec) for spec in specs]
    for items in lists:
        case.out.packet(*items.pop(0))
    registers = RegisterTraffic(case, True)
    extra = [[(registers.unicast_read(), cf.PKT_QUEUE)] for _ in range(case.pick(1, 5))]
    for packet, packet_flags in interleave(case, lists + extra):
        case.out.packet(packet, packet_flags)

    # Lower the budget mid-pattern, check the paused streams, raise it again
    case.out.idle(case.pick(500, 900))
    case.budget(target)
    case.out.watch_budget(cf.ANY_STREAM, pk.EVENT_PAUSED, len(paused), 30000)
    for spec in paused:
        case.out.apb_read(rg.stream_word(spec.number, rg.STREAM_STATE), STATE_PAUSED, STATE_MASK)
    for spec in specs[:kept]:
        case.out.apb_read(rg.stream_word(spec.number, rg.STREAM_STATE), STATE_ADMITTED, STATE_MASK)
    case.out.apb_read(rg.LIVE_BUDGET, target, 0xFFFF)
    case.out.apb_read(rg.ADMITTED_WEIGHT, target, 0xFFFF)
    case.out.apb_read(rg.PAUSING_WEIGHT, 0, 0xFFFF)
    side_traffic(case, case.pick(1, 3))
    case.budget(FULL_BUDGET)
    case.out.watch_budget(cf.ANY_STREAM, pk.EVENT_RESUMED, len(paused), 30000)
    case.out.wait_drain(sum(case.stream_cycles(spec) for spec in specs) * 2 + 40000)
    for spec, results in streams:
        check_window(case, spec, results)
    case.out.apb_read(rg.ADMITTED_WEIGHT, 0, 0xFFFF)
    case.out.apb_read(rg.LIVE_BUDGET, FULL_BUDGET, 0xFFFF)
    check_counters(case)


def check_counters(case):
    for addr in rg.ERROR_COUNTERS:
        if addr == rg.ERR_EGRESS_DROP:
            case.out.check_drops(addr)
        else:
            case.out.apb_read(addr, case.errors[addr])


def random_mix_case(build, seed):
    case = MixScenario(f"random_mix_{seed}_{build.name}", build, seed)
    case.boot_fields({})
    case.finish_boot()
    case.budget(FULL_BUDGET)
    rounds = ["mix"] * MIX_ROUNDS
    rounds.insert(case.pick(0, MIX_ROUNDS), "budget")
    with_mbist = case.pick(0, MIX_ROUNDS - 1)
    position = 0
    for number, kind in enumerate(rounds):
        case.out.note(number)
        if kind == "budget":
            budget_round(case)
        else:
            mix_round(case, position == with_mbist)
            position += 1
    return case


def short_packets_case(build):
    """Streams whose data packets carry one to three payload words, each run alone."""
    case = MixScenario(f"short_packets_{build.name}", build, 0)
    case.out.description = "scan streams of short data packets, each alone"
    case.boot_fields({})
    case.finish_boot()
    case.budget(FULL_BUDGET)
    case.configure_nodes(case.everything(), fail_limit=16, offset=4, multicast=True)
    case.out.wait_drain(4000)
    rect = pk.Rect(0, 0, case.build.grid - 1, case.build.grid - 1, 3)
    setups = [(pk.FORMAT_LOAD_ONLY, [3]), (pk.FORMAT_COMPARE, [7, 2]), (pk.FORMAT_LOAD_ONLY, [2]),
              (pk.FORMAT_LOAD_ONLY, [1]), (pk.FORMAT_COMPARE, [2, 3])]
    for number, (fmt, sizes) in enumerate(setups):
        case.out.note(number)
        spec = case.make_stream(11 + number, rect, patterns=8, shift_count=41, divisor=13,
                                window=116, weight=2, fails=3, fmt=fmt, compare=1,
                                packet_sizes=sizes)
        sequence, results = case.expect_stream(spec)
        case.expect_fails(spec, results)
        for packet, flags in stream_items(spec):
            case.out.packet(packet, flags)
        case.out.wait_drain(case.stream_cycles(spec) * 2)
        check_window(case, spec, results)
    return case


def builder(seed):
    return lambda build: random_mix_case(build, seed)


CASES = {f"random_mix_{seed}": builder(seed) for seed in SEEDS}
BUILD_LIST = {f"random_mix_{seed}": ["small", "large"] if seed in LARGE_SEEDS else ["small"]
              for seed in SEEDS}
CASES["short_packets"] = short_packets_case
BUILD_LIST["short_packets"] = ["small"]
