# Core and TAP resets in the middle of TAP injections and register accesses

import casefile as cf
import network as nw
import packets as pk
import registers as rg
import tap
from scenario import Scenario

# Use an unlisted node address, so that a delivered write changes nothing
UNLISTED = 0x80
BUDGET_RESET = 0xFFFF

# Count tck edges from the start of a scan to its update and to the start of an access
INJECT_UPDATE_EDGE = 4 + tap.INJECT_WIDTH
ACCESS_START_EDGE = 5 + tap.ACCESS_WIDTH


def booted(name, description, build, seed, max_cycles):
    case = Scenario(name, build, [index % 4 for index in range(build.tiles)], description, seed,
                    max_cycles)
    case.boot()
    case.finish_boot(check_table=False)
    return case


def chip_id(build):
    return rg.ID_SMALL if build.name == "small" else rg.ID_LARGE


def decoy_packet(case, target, readers):
    """An acknowledged write whose payload words are each a whole read packet, so a tail
    that reached the bridge as packets of its own would give read data or length errors."""
    tx, ty = case.coords(target)
    reads = [pk.unicast_read(*case.coords(index), nw.NODE_ID, 1, case.next_tag()).words[0]
             for index in readers]
    tag = case.next_tag()
    return pk.unicast_write(tx, ty, UNLISTED, reads, tag, ack=True), tag


def model_core_reset(case):
    case.out.expect_repair(cf.ALL_TILES, nw.repair_field_words(0))
    case.chip.core_reset()
    for tile in case.chip.tiles:
        tile.reset()
    case.fail_limit = [0xFFFF] * case.build.tiles
    case.capture_offset = [0] * case.build.tiles


def counters_clear(case, abandon=0):
    for addr in rg.ERROR_COUNTERS:
        case.out.apb_read(addr, abandon if addr == rg.ERR_TAP_ABANDON else 0)


def inject_and_read_back(case, target, value):
    """An injected write with acknowledge, then an injected read of the same register."""
    tx, ty = case.coords(target)
    tag = case.next_tag()
    case.out.expect_egress(pk.write_ack(tx, ty, tag, nw.NODE_SCRATCH))
    case.out.tap_inject(pk.unicast_write(tx, ty, nw.NODE_SCRATCH, [value], tag, True))
    case.chip.write_register(target, nw.NODE_SCRATCH, value)
    case.out.wait_drain(20000)
    tag = case.next_tag()
    case.out.expect_egress(pk.read_data(tx, ty, tag, nw.NODE_SCRATCH,
                                        [case.chip.read_register(target, nw.NODE_SCRATCH)]))
    case.out.tap_inject(pk.unicast_read(tx, ty, nw.NODE_SCRATCH, 1, tag))
    case.out.wait_drain(20000)


def access_after(case, value):
    case.out.tap_reg(cf.TAP_REG_WRITE, rg.BUDGET, value)
    case.out.apb_read(rg.BUDGET, value)
    case.out.tap_reg(0, rg.BUDGET, expected=value)


def core_reset_case(build):
    case = booted(f"tap_core_reset_{build.name}",
                  "core resets while a packet is injected through the TAP and while a TAP access is in flight",
                  build, 1601, 3000000)
    last = build.tiles - 1
    readers = [1, 2, last - 2, last - 1, last, 0]
    dropped = 0

    # Hold the core reset from the scan of word k until after the packet
    rounds = [(0, 2), (1, 20), (3, 33), (6, 2), (2, INJECT_UPDATE_EDGE - 5)]
    for position, (pushed, edge) in enumerate(rounds):
        target = 3 + position
        packet, _ = decoy_packet(case, target, readers)
        if pushed:
            case.out.tap_inject(packet, 0, pushed=pushed)
            case.out.idle(100)
        model_core_reset(case)
        case.out.tap_core_reset(cf.TAP_CORE_FALL, edge)
        case.out.tap_inject(pk.Packet(packet.words[pushed:]))
        dropped += len(packet.words) - pushed
        case.out.idle(40)
        case.out.tap_inject_status(dropped, 0, 0, 0)
        case.out.tap_core_reset(cf.TAP_CORE_RISE, 6)
        case.out.tap_reg(0, rg.ID, expected=chip_id(build))
        case.finish_boot(check_table=False)
        case.out.tap_inject_status(dropped, 0, 0, tap.FIFO_WORDS)
        counters_clear(case)
        inject_and_read_back(case, target, 0xA5000000 + position)
        access_after(case, 0x100 + position)

    # Pulse the core reset in the scan of word k, ending long before its update
    pulses = [(0, 4, 10), (1, 4, 2), (2, 10, 10), (4, 4, 60), (6, 4, 10), (3, 20, 3),
              (0, 12, 2)]
    for position, (pushed, edge, cycles) in enumerate(pulses):
        target = (8 + position) % build.tiles
        packet, tag = decoy_packet(case, target, readers)
        if pushed:
            case.out.tap_inject(packet, 0, pushed=pushed)
            case.out.idle(100)
        model_core_reset(case)
        if pushed == 0:
            # Expect the whole packet, because nothing was open at the reset
            tx, ty = case.coords(target)
            case.out.expect_egress(pk.write_ack(tx, ty, tag, UNLISTED))
        else:
            dropped += len(packet.words) - pushed
        case.out.tap_core_reset(cf.TAP_CORE_PULSE, edge, cycles)
        case.out.tap_inject(pk.Packet(packet.words[pushed:]))
        case.out.idle(200)
        case.out.tap_inject_status(dropped, 0, 0, tap.FIFO_WORDS)
        case.finish_boot(check_table=False)
        counters_clear(case)
        inject_and_read_back(case, target, 0x5A000000 + position)
        access_after(case, 0x200 + position)

    # Reset the core around the start of a TAP write. A reset before the start must end the
    # access with the error bit, and one after it allows either outcome.
    full = (1 << tap.ACCESS_WIDTH) - 1
    for position, edge in enumerate((ACCESS_START_EDGE - 6, ACCESS_START_EDGE - 1,
                                     ACCESS_START_EDGE, ACCESS_START_EDGE + 1,
                                     ACCESS_START_EDGE + 4)):
        value = 0x300 + position
        model_core_reset(case)
        case.out.tap_core_reset(cf.TAP_CORE_FALL, edge)
        case.out.tap_reg(cf.TAP_REG_WRITE | cf.TAP_REG_NO_WAIT, rg.BUDGET, value)
        case.out.idle(200)
        mask = full if edge < ACCESS_START_EDGE else full & ~(1 << 50)
        case.out.expect_tap_capture(tap.access_capture(1, 0, 1, rg.BUDGET, 0), mask)
        case.out.tap_scan(tap.ACCESS_WIDTH, 0)
        case.out.tap_core_reset(cf.TAP_CORE_RISE, 6)
        case.out.tap_reg(0, rg.ID, expected=chip_id(build))
        case.finish_boot(check_table=False)
        case.out.apb_read(rg.BUDGET, BUDGET_RESET)
        counters_clear(case)
        access_after(case, 0x400 + position)

    # Pulse the core reset just after a TAP read starts, then check the next access
    model_core_reset(case)
    case.out.tap_core_reset(cf.TAP_CORE_PULSE, ACCESS_START_EDGE, 4)
    case.out.tap_reg(cf.TAP_REG_NO_WAIT, rg.AGE_LIMIT, 0)
    case.out.idle(200)
    case.out.expect_tap_capture(tap.access_capture(0, 0, 0, rg.AGE_LIMIT, 0),
                                full & ~(1 << 50) & ~0xFFFFFFFF)
    case.out.tap_scan(tap.ACCESS_WIDTH, 0)
    case.finish_boot(check_table=False)
    counters_clear(case)
    access_after(case, 0x500)
    inject_and_read_back(case, last, 0x600DCAFE)
    return case


def trst_inject_case(build):
    case = booted(f"tap_trst_inject_{build.name}",
                  "trst_n during TAP injections while an AXI4-Stream stream runs",
                  build, 1602, 3000000)
    grid = build.grid
    case.budget(0xFFFF)
    case.configure_nodes(case.everything(), fail_limit=16, offset=4)
    case.out.wait_drain(4000)

    # Run a long stream on the lower half through every round
    lower = pk.Rect(0, grid // 2, grid - 1, grid - 1, pk.TYPE_ANY)
    spec = case.make_stream(11, lower, patterns=24, shift_count=64, divisor=16, window=64,
                            fails=3)
    sequence, results = case.expect_stream(spec)
    case.expect_fails(spec, results)
    case.out.packet(spec.open_packet(), cf.PKT_OPEN | cf.PKT_QUEUE)
    for packet in spec.data_packets():
        case.out.packet(packet, cf.PKT_QUEUE)
    case.out.packet(spec.close_packet(), cf.PKT_QUEUE)

    # Reset the TAP after k words, in the shift of the next word or right after the last push
    upper = [index for index in range(build.tiles) if case.coords(index)[1] < grid // 2]
    readers = upper[:6]
    abandoned = 0
    written = []
    rounds = [(1, True), (3, True), (6, True), (2, False), (5, False), (4, True)]
    for position, (pushed, in_shift) in enumerate(rounds):
        target = upper[position % len(upper)]
        packet, _ = decoy_packet(case, target, readers)
        case.out.tap_inject(packet, 0, pushed=pushed)
        if in_shift:
            case.out.idle(100)
            case.out.tap_reset(cf.TAP_RESET_IN_SHIFT, cycles=3, bits=20)
        else:
            case.out.tap_reset(cf.TAP_RESET_TRST, cycles=2)
        abandoned += 1
        case.out.tap_inject_status(0, 0, 0, tap.FIFO_WORDS)
        case.out.apb_read(rg.ERR_TAP_ABANDON, abandoned)

        # Inject a write and make a TAP access right after, checked at the end
        tx, ty = case.coords(target)
        tag = case.next_tag()
        value = 0xC0DE0000 + position
        case.out.expect_egress(pk.write_ack(tx, ty, tag, nw.NODE_SCRATCH))
        case.out.tap_inject(pk.unicast_write(tx, ty, nw.NODE_SCRATCH, [value], tag, True))
        case.chip.write_register(target, nw.NODE_SCRATCH, value)
        written.append(target)
        case.out.tap_reg(0, rg.ID, expected=chip_id(build))

    # Check the stream and read back every written register
    case.out.wait_drain(case.stream_cycles(spec) + 200000)
    case.check_stream_stats(spec, results)
    for target in sorted(set(written)):
        tx, ty = case.coords(target)
        tag = case.next_tag()
        case.out.expect_egress(pk.read_data(tx, ty, tag, nw.NODE_SCRATCH,
                                            [case.chip.read_register(target, nw.NODE_SCRATCH)]))
        case.out.tap_inject(pk.unicast_read(tx, ty, nw.NODE_SCRATCH, 1, tag))
    case.out.wait_drain(20000)
    counters_clear(case, abandoned)
    return case


CASES = {
    "tap_core_reset": core_reset_case,
    "tap_trst_inject": trst_inject_case,
}

BUILD_LIST = {name: ["small"] for name in CASES}
