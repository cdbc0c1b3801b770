# Capture handshake, repair hold, read timeout and mid-traffic reset cases

import capture
import casefile as cf
import fuse
import mbist
import network as nw
import packets as pk
import registers as rg
from repair_cases import PULSE_WIDTH, RepairScenario, prepare_mbist
from scenario import Scenario
from tile import CHAIN_LENGTH

CAPTURE_WINDOW = 24
CAPTURE_DIVISOR = 4
DEFAULT_TIMEOUT = 100

READ_TIMEOUT_CYCLES = 4096


# Capture handshake

def capture_settings(members):
    """Clock controller mode, delay and capture timeout of each tile of the stream."""
    settings = {index: (capture.NORMAL, 4, DEFAULT_TIMEOUT) for index in members}
    late = [
        (capture.NORMAL, 50, DEFAULT_TIMEOUT),   # acknowledge after the window, before release
        (capture.NEVER, 4, DEFAULT_TIMEOUT),     # released after the window
        (capture.NEVER, 4, 10),                  # timed out and released inside the window
        (capture.NORMAL, 50, 0),                 # no timeout: answered after the done response
        (capture.NORMAL, 120, 200),              # answer long after the window
    ]
    for index, setting in zip(members[1:], late):
        settings[index] = setting
    return settings


def expect_capture_errors(case, spec, settings):
    """Capture errors of each tile from the handshake model, the same for either phase."""
    errors = {}
    for index in case.chip.members(spec.rect):
        mode, delay, timeout = settings[index]
        results = [capture.run_windows(capture.ClockController(mode, delay), spec.windows,
                                       spec.capture_window, spec.shift_count * spec.divisor,
                                       timeout, phase) for phase in (0, 1)]
        assert results[0].errors == results[1].errors
        assert results[0].requests == results[1].requests == spec.windows
        errors[index] = results[0].errors
    return errors


def check_done_order(case, spec, settings):
    # Without a timeout the done response does not wait for the handshake
    case.out.wait_event(spec.number, pk.EVENT_DONE, case.stream_cycles(spec))
    for index in case.chip.members(spec.rect):
        mode, delay, timeout = settings[index]
        if timeout == 0:
            continue
        if mode == capture.NEVER:
            case.out.check_done_after(index, spec.number, pk.EVENT_DONE, timeout, False)
        elif delay > 4:
            case.out.check_done_after(index, spec.number, pk.EVENT_DONE, 0, True)


def capture_late_case(build):
    case = Scenario(f"capture_late_{build.name}", build, [0] * build.tiles,
                    "late and missing capture acknowledges across a stream boundary", 2101, 600000)
    case.boot()
    case.finish_boot(check_table=False)
    case.budget(0xFFFF)
    rect = pk.Rect(0, 0, 3, 1, pk.TYPE_ANY)
    members = case.chip.members(rect)
    settings = capture_settings(members)

    # Set the timeouts and the clock controllers
    case.configure_nodes(rect, fail_limit=16, offset=0, timeout=DEFAULT_TIMEOUT, multicast=True)
    for index in members:
        mode, delay, timeout = settings[index]
        if timeout != DEFAULT_TIMEOUT:
            case.write_node(index, nw.NODE_CAPTURE_TIMEOUT, [timeout], ack=True)
        case.out.clock_mode(index, mode, delay)
    case.out.wait_drain(4000)

    # Two streams over the same tiles, the second opened while the first still runs
    first = case.make_stream(12, rect, patterns=3, shift_count=CHAIN_LENGTH,
                             divisor=CAPTURE_DIVISOR, window=CAPTURE_WINDOW, fails=0, compare=0)
    second = case.make_stream(13, rect, patterns=2, shift_count=CHAIN_LENGTH,
                              divisor=CAPTURE_DIVISOR, window=CAPTURE_WINDOW, fails=0, compare=0)
    stream_errors = {}
    stream_results = {}
    for spec in (first, second):
        _, results = case.expect_stream(spec)
        errors = expect_capture_errors(case, spec, settings)
        stream_errors[spec.number] = errors
        stream_results[spec.number] = results
    case.out.expect_order(first.number, pk.EVENT_DONE, second.number, pk.EVENT_ADMITTED)

    case.send_stream(first)
    second_packets = second.data_packets()
    case.out.packet(second.open_packet(), cf.PKT_OPEN)
    for packet in second_packets[:nw.START_CREDITS]:
        case.out.packet(packet, cf.PKT_WAIT_CREDIT)

    # The first stream's done waits for every handshake of its tiles to close
    check_done_order(case, first, settings)
    for packet in second_packets[nw.START_CREDITS:]:
        case.out.packet(packet, cf.PKT_WAIT_CREDIT)
    case.out.packet(second.close_packet())
    check_done_order(case, second, settings)
    case.out.wait_drain(case.stream_cycles(first) + case.stream_cycles(second))

    # Stream windows and the node counters of the second stream
    for spec in (first, second):
        case.check_stream_stats(spec, stream_results[spec.number],
                                capture_errors=sum(stream_errors[spec.number].values()))
    for index in members:
        case.chip.registers[index][nw.NODE_CAPTURE_ERRORS] = stream_errors[second.number][index]
        case.read_node(index, nw.NODE_CAPTURE_ERRORS)
    case.out.wait_drain(4000)
    return case


# Repair load during MBIST

def repair_packets(tx, ty, field):
    words = nw.repair_field_words(field)
    return [pk.make_packet(pk.CLASS_REPAIR, pk.unicast_addressing(tx, ty, offset), 0,
                           words[offset:offset + count])
            for offset, count in ((0, 7), (7, 7), (14, 6))]


def spare_row_field(case, index, on_fault):
    """One spare row of a tested memory of the tile.

    With on_fault the row is a faulty one of the last memory that the run tests, so a load
    that reached the chain during the run would hide that fault from the run.
    """
    if on_fault:
        memory = max(case.memories[index].geometries)
        row = case.memories[index].memories[memory].faults[0].first
    else:
        memory = min(case.memories[index].geometries)
        model = case.memories[index].memories[memory]
        taken = {fault.first for fault in model.faults}
        row = max(row for row in range(model.geometry.rows) if row not in taken)
    return mbist.make_record([row], []) << (mbist.RECORD_BITS * memory)


def repair_during_mbist_case(build):
    case = RepairScenario(f"repair_during_mbist_{build.name}", build, [0] * build.tiles,
                          "repair loads sent to tiles while their MBIST runs, then signatures, a session and a boot",
                          2202, 4000000)
    rect = pk.Rect(0, 0, 1, 0, pk.TYPE_ANY)
    program = prepare_mbist(case, rect)
    early, late = case.chip.members(rect)
    loads = {early: spare_row_field(case, early, False), late: spare_row_field(case, late, True)}

    # The run reads back zero chains and is not changed by the loads, which follow it
    number = 44
    runs = {}
    for index in (early, late):
        run = case.runs_for(index, program)
        runs[index] = run
        case.out.expect_readback(index, nw.REPAIR_FIELD_BITS)
        case.out.expect_repair(index, nw.repair_field_words(loads[index]))
    case.out.expect_egress(pk.stream_event(number, pk.EVENT_ADMITTED))
    case.out.expect_egress(pk.stream_event(number, pk.EVENT_DONE))
    case.out.packet(pk.open_command(number, rect, mode=pk.MODE_MBIST, weight=1,
                                    capture_window=0, shift_count=0), cf.PKT_OPEN)
    case.out.packet(pk.close_command(number, rect))
    case.out.wait_event(number, pk.EVENT_ADMITTED, 4000)

    # One load arrives during the read-back and one during the memory tests
    case.out.idle(200)
    for packet in repair_packets(*build.coords(early), loads[early]):
        case.out.inject_repair(packet)
    test_cycles = case.run_cycles(late, program) - nw.REPAIR_FIELD_BITS
    assert test_cycles > 800
    case.out.idle(nw.REPAIR_FIELD_BITS + test_cycles // 2 - 200)
    for packet in repair_packets(*build.coords(late), loads[late]):
        case.out.inject_repair(packet)
    case.out.wait_drain(2 * max(case.run_cycles(index, program) for index in (early, late))
                        + 8000)
    for index in (early, late):
        case.out.check_load_after(index)
    case.check_mbist_window(number, runs, 1)
    for index in (early, late):
        case.read_signature(index)
    case.out.wait_drain(8000)

    # The session holds the repairs of the run without the loads
    case.fuse_timing(PULSE_WIDTH)
    case.program_session()

    # A second run reads back the loaded chains and counts their spares as used
    for index in (early, late):
        case.chains[index] = loads[index]
    runs = case.run_mbist(45, rect, program)
    for index in (early, late):
        case.read_signature(index)
    case.out.wait_drain(8000)

    # The boot loads the session, not the loads
    case.boot_image()
    case.finish_boot(check_table=False)
    return case


# Signature read timeout

def expect_timeout_status(case, timeouts):
    status = rg.PROG_DONE | rg.PROG_ABORTED | rg.prog_cause(rg.CAUSE_READ_TIMEOUT)
    case.out.apb_read(rg.PROG_STATUS, status, rg.PROG_STATUS_MASK)
    case.out.apb_read(rg.PROG_SESSION_TILES, 0)
    case.out.apb_read(rg.ERR_READ_TIMEOUT, timeouts)


def signature_timeout_case(build):
    case = RepairScenario(f"signature_timeout_{build.name}", build, [0] * build.tiles,
                          "programming sessions whose signature read the testbench withholds",
                          2303, 4000000)
    rect = pk.Rect(0, 0, 1, 1, pk.TYPE_ANY)
    program = prepare_mbist(case, rect)
    case.run_mbist(46, rect, program)
    for index in case.chip.members(rect):
        case.read_signature(index)
    case.out.wait_drain(8000)
    case.fuse_timing(PULSE_WIDTH)
    first_tile, last_tile = 0, max(case.chip.members(rect))

    # The first tile never answers: the session ends after the timeout with nothing programmed
    case.out.apb_read(rg.ERR_READ_TIMEOUT, 0)
    case.out.withhold(first_tile, True)
    case.start_program()
    case.out.idle(READ_TIMEOUT_CYCLES - 200)
    case.out.apb_read(rg.PROG_STATUS, rg.PROG_BUSY, rg.PROG_BUSY | rg.PROG_DONE)
    case.out.apb_poll(rg.PROG_STATUS, rg.PROG_DONE, rg.PROG_DONE, 1200)
    expect_timeout_status(case, 1)
    case.out.apb_read(rg.PROG_SESSION_WORDS, 0)
    case.out.apb_read(rg.PROG_TOKEN_BITS, 0)
    case.out.apb_read(rg.PROG_ENCODE_BYTES, 0)
    case.out.apb_read(rg.PROG_NEXT_FREE, case.next_free)
    case.out.fuse_compare(0, case.image)

    # Its late answer is dropped, and the next session commits the same repairs
    case.out.withhold(first_tile, False)
    case.out.wait_drain(4000)
    case.program_session()

    # New repairs, then the last tile with repairs is withheld after token words went out
    for index in case.chip.members(rect):
        case.write_geometry(index)
        for memory, geometry in case.memories[index].geometries.items():
            case.add_fault(index, memory, mbist.Fault(mbist.CELL, geometry.rows - 1, 0, 0, 1))
    case.write_program(rect, program, case.control_enable)
    case.out.wait_drain(8000)
    case.run_mbist(47, rect, program)
    case.out.withhold(last_tile, True)
    case.start_program()
    case.out.apb_poll(rg.PROG_STATUS, rg.PROG_DONE, rg.PROG_DONE, 4 * READ_TIMEOUT_CYCLES)
    expect_timeout_status(case, 2)

    # The session keeps its length behind the committed one, and its mask words stay blank
    case.out.apb_read_diff(rg.PROG_NEXT_FREE, rg.PROG_SESSION_WORDS, case.next_free)
    case.out.fuse_compare(case.next_free + 1, [0] * fuse.mask_words(build.tiles))
    case.out.withhold(last_tile, False)
    case.out.wait_drain(4000)

    # The boot skips the cut session by its length and loads the committed one
    merged, flags, walk = case.boot_image()
    case.finish_boot(check_table=False)
    case.out.apb_read(rg.BOOT_STATUS,
                      rg.BOOT_WALK_CHECKED | rg.BOOT_FUSE_RELEASED | rg.BOOT_LOADED,
                      rg.BOOT_STATUS_MASK)
    case.out.apb_read(rg.BOOT_SESSIONS, 1 | (1 << 8) | (1 << 24))
    return case


# Core reset under traffic

def mid_traffic_reset_case(build):
    case = RepairScenario(f"mid_traffic_reset_{build.name}", build, [0] * build.tiles,
                          "a one-cycle core reset while every tile shifts or tests its memories",
                          2404, 2000000)
    grid = build.grid
    shifting = pk.Rect(0, 0, grid - 1, grid - 2, pk.TYPE_ANY)
    testing = pk.Rect(0, grid - 1, grid - 1, grid - 1, pk.TYPE_ANY)
    case.boot_image()
    case.finish_boot(check_table=False)
    case.budget(0xFFFF)

    # Long MBIST runs on the last row of tiles
    geometry = mbist.Geometry(32, 2, 256)
    enables = {}
    for index in case.chip.members(testing):
        case.configure_memories(index, {0: (geometry, []), 1: (geometry, [])})
        enables[index] = 0b11
    case.set_enables(enables)
    case.write_program(testing, mbist.march_c_minus(mbist.CHECKERBOARD), enables)
    case.out.wait_drain(8000)

    # A fast scan stream with fail entries on the other tiles
    spec = case.make_stream(20, shifting, patterns=30, divisor=2, window=32, fails=20)
    _, results = case.expect_stream(spec)
    case.expect_fails(spec, results)
    for index in case.chip.members(testing):
        case.out.expect_readback(index, nw.REPAIR_FIELD_BITS)
    case.out.expect_egress(pk.stream_event(21, pk.EVENT_ADMITTED))
    case.out.expect_egress(pk.stream_event(21, pk.EVENT_DONE))
    case.out.packet(pk.open_command(21, testing, mode=pk.MODE_MBIST, weight=1,
                                    capture_window=0, shift_count=0), cf.PKT_OPEN)
    case.out.packet(pk.close_command(21, testing))
    case.out.packet(spec.open_packet(), cf.PKT_OPEN)
    for packet in spec.data_packets()[:nw.START_CREDITS]:
        case.out.packet(packet, cf.PKT_WAIT_CREDIT)
    case.out.idle(nw.REPAIR_FIELD_BITS + 400)

    # Every tile output and port goes quiet in the reset's only cycle, and the first access
    # after it finds nothing admitted
    case.out.abandon()
    case.boot_image(reset_step=lambda: case.out.core_reset(
        1, cf.RESET_APB_FIRST | cf.RESET_MID_TRAFFIC | (build.tiles << 8), rg.ADMITTED_WEIGHT, 0))
    case.finish_boot(check_table=False)
    for addr in rg.ERROR_COUNTERS:
        case.out.apb_read(addr, 0)

    # Every node left reset in the same cycle: alternate offsets capture at their own phase
    case.budget(0xFFFF)
    everything = case.everything()
    case.configure_nodes(everything, fail_limit=16, offset=0, multicast=True)
    for index in range(build.tiles):
        if index % 2:
            case.write_node(index, nw.NODE_CAPTURE_OFFSET, [1], ack=True)
    case.out.wait_drain(4000)
    spec = case.make_stream(22, everything, patterns=3, divisor=4, window=32, fails=3)
    _, results = case.expect_stream(spec)
    case.expect_fails(spec, results)
    case.send_stream(spec)
    case.out.wait_drain(case.stream_cycles(spec))
    case.check_stream_stats(spec, results)
    return case


CASES = {
    "capture_late": capture_late_case,
    "repair_during_mbist": repair_during_mbist_case,
    "signature_timeout": signature_timeout_case,
    "mid_traffic_reset": mid_traffic_reset_case,
}

BUILD_LIST = {
    "capture_late": ["small", "large"],
    "repair_during_mbist": ["small"],
    "signature_timeout": ["small"],
    "mid_traffic_reset": ["small"],
}
