# TAP test cases at the top level

import casefile as cf
import network as nw
import packets as pk
import registers as rg
import tap
from scenario import Scenario

RACE_OFFSETS = range(4, 24)


def booted(name, build, description, seed, max_cycles):
    case = Scenario(name, build, [index % 4 for index in range(build.tiles)], description, seed,
                    max_cycles)
    case.boot()
    case.finish_boot(check_table=False)
    return case


def expect_idcode(case, shifted_in=0, length=tap.IDCODE_WIDTH):
    case.out.expect_tap_capture(tap.scan_out(tap.IDCODE_VALUE, tap.IDCODE_WIDTH, shifted_in, length),
                                (1 << length) - 1)
    case.out.tap_scan(length, shifted_in)


def expect_bypass(case, value, length):
    case.out.expect_tap_capture(tap.scan_out(0, 1, value, length), (1 << length) - 1)
    case.out.tap_scan(length, value)


def tap_read(case, addr, expected, mask=0xFFFFFFFF, error=0):
    case.out.tap_reg(0, addr, expected=expected, mask=mask, error=error)


def tap_write(case, addr, data, error=0, flags=0):
    case.out.tap_reg(cf.TAP_REG_WRITE | flags, addr, data, error=error)


def rebooted(case, reset_edge, release_edge):
    """Reset the core from a TAP scan and release it for a timed TAP access."""
    case.out.expect_repair(cf.ALL_TILES, nw.repair_field_words(0))
    case.out.tap_core_reset(cf.TAP_CORE_FALL, reset_edge)
    case.chip.core_reset()
    for tile in case.chip.tiles:
        tile.reset()
    case.fail_limit = [0xFFFF] * case.build.tiles
    case.capture_offset = [0] * case.build.tiles
    case.out.tap_core_reset(cf.TAP_CORE_RISE, release_edge)


def basic_case(build):
    case = booted(f"tap_basic_{build.name}", build, "IDCODE, BYPASS, the IR capture and TAP resets",
                  1501, 200000)
    rng = case.rng

    # IDCODE from trst_n, with the tdi bits following it
    expect_idcode(case)
    expect_idcode(case, int(rng.integers(0, 1 << 32)), 64)

    # BYPASS delays by one bit
    case.out.tap_ir(tap.BYPASS, tap.IR_CAPTURE)
    expect_bypass(case, int(rng.integers(0, 1 << 40)), 40)

    # Unused codes select the bypass register
    for code in range(1 << tap.IR_WIDTH):
        if code in (tap.IDCODE, tap.REG_ACCESS, tap.INJECT):
            continue
        case.out.tap_ir(code, tap.IR_CAPTURE)
        expect_bypass(case, int(rng.integers(0, 1 << 16)), 16)

    # Register lengths, with the shifted-in bits kept clear of start and push
    case.out.tap_ir(tap.REG_ACCESS, tap.IR_CAPTURE)
    filler = int(rng.integers(0, 1 << 9))
    case.out.expect_tap_capture(tap.scan_out(0, tap.ACCESS_WIDTH, filler, 60), (1 << 60) - 1)
    case.out.tap_scan(60, filler)
    case.out.tap_ir(tap.INJECT, tap.IR_CAPTURE)
    filler = int(rng.integers(0, 1 << 6))
    status = tap.inject_capture(False, False, 0, tap.FIFO_WORDS)
    case.out.expect_tap_capture(tap.scan_out(status, tap.INJECT_WIDTH, filler, 40), (1 << 40) - 1)
    case.out.tap_scan(40, filler)

    # Five tms-high edges select IDCODE
    case.out.tap_ir(tap.BYPASS, tap.IR_CAPTURE)
    case.out.tap_reset(cf.TAP_RESET_TMS)
    expect_idcode(case)

    # trst_n in the middle of a shift, then IDCODE in the first usable cycle
    case.out.tap_ir(tap.BYPASS, tap.IR_CAPTURE)
    case.out.tap_reset(cf.TAP_RESET_IN_SHIFT, cycles=3, bits=7)
    expect_idcode(case)
    return case


def registers_case(build):
    case = booted(f"tap_registers_{build.name}", build,
                  "register reads and writes through the TAP against APB, and racing writes",
                  1502, 300000)
    chip_id = rg.ID_SMALL if build.name == "small" else rg.ID_LARGE

    # The same registers and values from both ports
    tap_read(case, rg.ID, chip_id)
    case.out.apb_read(rg.ID, chip_id)
    tap_write(case, rg.BUDGET, 0x1234)
    case.out.apb_read(rg.BUDGET, 0x1234)
    tap_read(case, rg.BUDGET, 0x1234)
    case.out.apb_write(rg.AGE_LIMIT, 0x2A)
    tap_read(case, rg.AGE_LIMIT, 0x2A)
    tap_write(case, rg.STREAM_TIMEOUT, 0x00ABCDEF)
    case.out.apb_read(rg.STREAM_TIMEOUT, 0x00ABCDEF)
    tap_write(case, rg.CONTROL, 0xFFFFFFFF)
    case.out.apb_read(rg.CONTROL, 0x1)
    tap_write(case, rg.CONTROL, 0)
    tap_read(case, rg.FUSE_PULSE_WIDTH, 0x42A)
    tap_read(case, rg.ERR_TAP_ABANDON, 0)
    for index in (0, build.tiles - 1):
        tap_read(case, rg.TILE_WINDOW + 4 * index, rg.tile_entry(case.chip.tile_types[index]),
                 rg.TILE_ENTRY_MASK)

    # Refused accesses
    tap_read(case, rg.UNMAPPED, 0, error=1)
    tap_write(case, rg.ID, 0x5A5A5A5A, error=1)
    tap_read(case, rg.BUDGET + 2, 0, error=1)
    case.out.apb_read(rg.ID, chip_id)

    # APB writes started at a sweep of offsets around the TAP update
    offsets = list(RACE_OFFSETS)
    for position, offset in enumerate(offsets):
        flags = cf.TAP_REG_WRITE | cf.TAP_REG_RACE
        if position == 0:
            flags |= cf.TAP_REG_RACE_FIRST
        if position == len(offsets) - 1:
            flags |= cf.TAP_REG_RACE_LAST
        case.out.tap_reg(flags, rg.BUDGET, 0x00AA, apb_data=0x0055, apb_offset=offset)
    case.budget(0xFFFF)
    case.out.apb_read(rg.BUDGET, 0xFFFF)
    return case


def inject_case(build):
    case = booted(f"tap_inject_{build.name}", build,
                  "streams injected through the TAP, alone and beside AXI4-Stream",
                  1503, 900000)
    case.budget(0xFFFF)
    case.configure_nodes(case.everything(), fail_limit=16, offset=4)
    case.out.wait_drain(2000)
    grid = build.grid
    tap_status = lambda: case.out.tap_inject_status(0, 0, 0, tap.FIFO_WORDS)

    # One stream through the TAP only
    rect = pk.Rect(0, 0, grid - 1, 0, pk.TYPE_ANY)
    spec = case.make_stream(5, rect, patterns=2, shift_count=12, divisor=4, window=64, fails=3)
    sequence, results = case.expect_stream(spec)
    case.expect_fails(spec, results)
    send_through_tap(case, spec)
    case.out.wait_drain(case.stream_cycles(spec) + 80000)
    case.check_stream_stats(spec, results)
    tap_status()

    # A TAP stream beside an AXI4-Stream stream on other tiles
    upper = pk.Rect(0, 1, grid - 1, 1, pk.TYPE_ANY)
    lower = pk.Rect(0, 2, grid - 1, grid - 1, pk.TYPE_ANY)
    tap_spec = case.make_stream(6, upper, patterns=2, shift_count=10, divisor=4, window=64, fails=2)
    axi_spec = case.make_stream(7, lower, patterns=6, shift_count=12, divisor=4, window=64, fails=2)
    specs = []
    for each in (tap_spec, axi_spec):
        sequence, results = case.expect_stream(each)
        case.expect_fails(each, results)
        specs.append((each, results))
    case.out.packet(axi_spec.open_packet(), cf.PKT_OPEN | cf.PKT_QUEUE)
    for packet in axi_spec.data_packets():
        case.out.packet(packet, cf.PKT_QUEUE)
    case.out.packet(axi_spec.close_packet(), cf.PKT_QUEUE)
    send_through_tap(case, tap_spec)
    case.out.wait_drain(case.stream_cycles(axi_spec) + 80000)
    for each, results in specs:
        case.check_stream_stats(each, results)
    tap_status()

    return case


def send_through_tap(case, spec):
    case.out.tap_inject(spec.open_packet(), cf.PKT_OPEN | cf.TAP_INJECT_ROOM)
    for packet in spec.data_packets():
        case.out.tap_inject(packet, cf.PKT_WAIT_CREDIT | cf.TAP_INJECT_ROOM)
    case.out.tap_inject(spec.close_packet(), cf.TAP_INJECT_ROOM)


def reset_case(build):
    case = booted(f"tap_reset_{build.name}", build,
                  "trst_n and rst_n each alone in mid-traffic, and the first access after each",
                  1504, 600000)
    chip_id = rg.ID_SMALL if build.name == "small" else rg.ID_LARGE

    # trst_n with half a packet sent: the bridge abandons it
    tx, ty = case.coords(2)
    lost = pk.unicast_write(tx, ty, nw.NODE_SCRATCH, [1, 2, 3], case.next_tag(), True)
    case.out.tap_inject(lost, 0, pushed=2)
    case.out.idle(400)
    case.out.tap_reset(cf.TAP_RESET_TRST, cycles=3)
    tag = case.next_tag()
    case.out.expect_egress(pk.write_ack(tx, ty, tag, nw.NODE_SCRATCH))
    case.out.tap_inject(pk.unicast_write(tx, ty, nw.NODE_SCRATCH, [0x77], tag, True))
    case.out.wait_drain(20000)
    case.out.tap_inject_status(0, 0, 0, tap.FIFO_WORDS)
    case.out.apb_read(rg.ERR_TAP_ABANDON, 1)
    case.out.apb_write(rg.ERR_TAP_ABANDON, 0)

    # trst_n with a write in flight: it may or may not land, and the capture starts from 0
    tap_write(case, rg.BUDGET, 0x7FFF, flags=cf.TAP_REG_NO_WAIT)
    case.out.tap_reset(cf.TAP_RESET_TRST, cycles=2)
    case.out.tap_ir(tap.REG_ACCESS, tap.IR_CAPTURE)
    case.out.expect_tap_capture(0, (1 << tap.ACCESS_WIDTH) - 1)
    case.out.tap_scan(tap.ACCESS_WIDTH, 0)
    tap_read(case, rg.BUDGET, 0x7FFF, 0x7FFF)
    case.out.apb_read(rg.BUDGET, 0x7FFF, 0x7FFF)
    case.budget(0xFFFF)

    # rst_n falls while IDCODE shifts; pushed words are dropped and accesses refused
    case.out.tap_ir(tap.IDCODE, tap.IR_CAPTURE)
    case.out.tap_core_reset(cf.TAP_CORE_FALL, 14)
    expect_idcode(case)
    case.out.idle(40)
    case.out.tap_inject_status(0, 0, 0, 0)
    case.out.tap_inject(pk.unicast_read(0, 0, nw.NODE_ID, 1, case.next_tag()))
    case.out.tap_inject_status(1, 0, 0, 0)
    tap_read(case, rg.ID, 0, error=1)

    # Release with the update in the second cycle: refused
    case.out.expect_repair(cf.ALL_TILES, nw.repair_field_words(0))
    case.chip.core_reset()
    for tile in case.chip.tiles:
        tile.reset()
    case.out.tap_core_reset(cf.TAP_CORE_RISE, 2)
    tap_read(case, rg.ID, 0, error=1)
    case.finish_boot(check_table=False)
    case.out.tap_inject_status(1, 0, 0, tap.FIFO_WORDS)

    # Reset again from a shift and release with the update in the sixth cycle: served
    case.out.tap_ir(tap.BYPASS, tap.IR_CAPTURE)
    case.out.tap_core_reset(cf.TAP_CORE_FALL, 6)
    expect_bypass(case, 0x1234, 24)
    case.out.idle(40)
    case.out.tap_core_reset(cf.TAP_CORE_RISE, 6)
    case.out.expect_repair(cf.ALL_TILES, nw.repair_field_words(0))
    case.chip.core_reset()
    for tile in case.chip.tiles:
        tile.reset()
    tap_read(case, rg.ID, chip_id)
    case.finish_boot(check_table=False)
    case.out.apb_read(rg.ID, chip_id)
    return case


CASES = {
    "tap_basic": basic_case,
    "tap_registers": registers_case,
    "tap_inject": inject_case,
    "tap_reset": reset_case,
}

BUILD_LIST = {name: ["small"] for name in CASES}
