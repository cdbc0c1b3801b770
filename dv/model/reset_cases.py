# MBIST abort and single-domain reset cases for the top-level testbench

import casefile as cf
import fuse
import mbist
import network as nw
import packets as pk
import redundancy as ra
import registers as rg
import repair_cases as rc
import tap_cases as tc
from scenario import BOOT_TIMEOUT, Scenario

FULL_BUDGET = 0xFFFF
STATE_QUEUED = 1
STATE_ERROR = 6
STATE_HELD = 1 << 8
STATE_MASK = 0x7
STATE_WORD_MASK = 0x01FF01FF
DEFAULT_TIMEOUT = 0x00100000
IRQ_STREAM_ERROR = 1 << 0
IRQ_ALL = 0x3F
MBIST_STATUS_ENDED = 1 << 2
MBIST_STATUS_ABORTED = 1 << 3
MBIST_OPERATIONS = 0x32
CAUSE_WALK = 5

# Engine timing of the MBIST chapter
START_CYCLES = 647
MEMORY_OVERHEAD = 14

# Two memories that finish early, a long clean one that the abort cuts, and one never reached
EARLY = {0: mbist.Geometry(16, 1, 24), 1: mbist.Geometry(20, 2, 16)}
LONG_MEMORY = 2
LONG = mbist.Geometry(72, 0, 2048)
LATE_MEMORY = 3
LATE = mbist.Geometry(12, 0, 32)
ABORT_TIMEOUT = 8000
AGE_LIMIT_RESET = 16
OPEN_DECODE_CYCLES = 200
ABORT_MARGIN = 1000


def cell_faults(rng, geometry, count):
    return [mbist.Fault(mbist.CELL, int(rng.integers(0, geometry.rows)),
                        int(rng.integers(0, geometry.columns)),
                        int(rng.integers(0, geometry.width)), int(rng.integers(0, 2)))
            for _ in range(count)]


def abort_layouts(case, members):
    """Every tile but the last runs the long memory; the last finishes before the abort."""
    layouts = {}
    for position, index in enumerate(members):
        layout = {memory: (geometry, cell_faults(case.rng, geometry, 2))
                  for memory, geometry in EARLY.items()}
        if position != len(members) - 1:
            layout[LONG_MEMORY] = (LONG, [])
            layout[LATE_MEMORY] = (LATE, cell_faults(case.rng, LATE, 1))
        layouts[index] = layout
    return layouts


def engine_cycles(program, geometries):
    """Cycles from the setup marker to the first operation of each memory, and to done."""
    starts = {}
    cycle = START_CYCLES
    for memory, geometry in sorted(geometries.items()):
        starts[memory] = cycle
        cycle += mbist.march_cycles(program, geometry) + MEMORY_OVERHEAD
    return starts, cycle


def set_run_registers(case, index, run, operations=None):
    for offset, word in enumerate(run.signature_words()):
        case.chip.registers[index][mbist.REG_SIGNATURE + offset] = word
    if operations is not None:
        last = max(memory for memory in range(mbist.MEMORIES) if run.tested >> memory & 1)
        case.chip.registers[index][mbist.REG_STATUS] = MBIST_STATUS_ENDED | (last << 4)
        case.chip.registers[index][MBIST_OPERATIONS] = operations


def check_done_sums(case, number, runs, state):
    done = [sum(run.done_words()[word] for run in runs.values()) for word in range(5)]
    word = lambda index: rg.stream_word(number, index)
    case.out.apb_read(word(rg.STREAM_STATE), state, STATE_WORD_MASK)
    case.out.apb_read(word(rg.STREAM_SHIFT_SLOTS), done[0])
    case.out.apb_read(word(rg.STREAM_LOST), done[1])
    case.out.apb_read(word(rg.STREAM_FAILS), done[2])
    case.out.apb_read(word(rg.STREAM_OVERFLOWS), done[3])
    case.out.apb_read(word(rg.STREAM_CAPTURE_ERRORS), done[4])
    case.out.apb_read(word(rg.STREAM_WEIGHT), len(runs))


def mbist_abort_case(build):
    case = rc.RepairScenario(f"mbist_abort_{build.name}", build, [0] * build.tiles,
                             "an MBIST stream aborted by its completion timeout mid-run, then run again",
                             1912, 800000)
    case.boot_fields({})
    case.finish_boot(check_table=False)
    case.budget(FULL_BUDGET)
    rect = pk.Rect(0, 0, 3, 0, pk.TYPE_ANY)
    members = case.chip.members(rect)
    program = mbist.march_c_minus(mbist.CHECKERBOARD)

    # The abort lands inside the long memory of every running tile
    layouts = abort_layouts(case, members)
    starts, _ = engine_cycles(program, {m: g for m, (g, _) in layouts[members[0]].items()})
    assert starts[LONG_MEMORY] + ABORT_MARGIN < ABORT_TIMEOUT
    assert ABORT_TIMEOUT + ABORT_MARGIN < starts[LATE_MEMORY]
    _, finished_cycles = engine_cycles(program, {m: g for m, (g, _) in layouts[members[-1]].items()})
    assert finished_cycles + ABORT_MARGIN < ABORT_TIMEOUT
    enables = {}
    for index in members:
        case.configure_memories(index, layouts[index])
        enables[index] = sum(1 << memory for memory in layouts[index])
    case.set_enables(enables)
    case.write_program(rect, program, enables)
    case.out.wait_drain(8000)

    # Model of the cut run: only the memories finished before the abort count
    number = 52
    early = sum(1 << memory for memory in EARLY)
    cut = {}
    for index in members:
        cut[index] = ra.run_tile(case.memories[index], program, enables[index] & early,
                                 case.chains[index])
        set_run_registers(case, index, cut[index])
        case.out.expect_readback(index, rc.READBACK_SHIFTS)
    case.out.expect_egress(pk.stream_event(number, pk.EVENT_ADMITTED))
    case.out.expect_egress(pk.stream_event(number, pk.EVENT_ERROR))
    case.out.expect_order(number, pk.EVENT_ADMITTED, number, pk.EVENT_ERROR)

    # Open with a short completion timeout; the error sends the abort marker
    case.out.apb_write(rg.STREAM_TIMEOUT, ABORT_TIMEOUT)
    case.out.packet(pk.open_command(number, rect, mode=pk.MODE_MBIST, weight=1, capture_window=0,
                                    shift_count=0), cf.PKT_OPEN)
    case.out.packet(pk.close_command(number, rect))
    # The release must follow the timeout within the margin; wait longer only to go on
    state_word = rg.stream_word(number, rg.STREAM_STATE)
    case.out.apb_poll(state_word, STATE_HELD | STATE_MASK, STATE_ERROR, ABORT_TIMEOUT + ABORT_MARGIN)
    case.out.apb_poll(state_word, STATE_HELD | STATE_MASK, STATE_ERROR, 3 * ABORT_TIMEOUT)
    case.out.wait_drain(4000)

    # Released without another event, every done response counted
    check_done_sums(case, number, cut, STATE_ERROR | rg.STATE_CLOSED | rg.STATE_END_SENT)
    case.out.apb_read(rg.ADMITTED_WEIGHT, 0, 0xFFFF)
    case.out.apb_read(rg.PAUSING_WEIGHT, 0, 0xFFFF)
    case.out.apb_read(rg.IRQ_STATUS, IRQ_STREAM_ERROR, IRQ_STREAM_ERROR)
    case.out.apb_write(rg.IRQ_STATUS, IRQ_ALL)

    # The test ports stay idle after the abort, and the signatures hold the finished memories
    for index in members:
        case.out.tile_mode(index, cf.TILE_IDLE)
    case.out.idle(3000)
    for index in members:
        case.out.tile_mode(index, cf.TILE_CHECKED)
        status = MBIST_STATUS_ENDED | (1 << 4)
        if cut[index].tested != enables[index]:
            status = MBIST_STATUS_ENDED | MBIST_STATUS_ABORTED | (LONG_MEMORY << 4)
        case.chip.registers[index][mbist.REG_STATUS] = status
        case.read_signature(index)
        case.read_node(index, mbist.REG_STATUS, 1)
    case.out.wait_drain(8000)

    # The same stream number runs the whole program again
    case.out.apb_write(rg.STREAM_TIMEOUT, DEFAULT_TIMEOUT)
    runs = case.run_mbist(number, rect, program)
    for index in members:
        operations = sum(mbist.march_cycles(program, geometry)
                         for geometry, _ in layouts[index].values())
        set_run_registers(case, index, runs[index], operations)
        case.read_signature(index)
        case.read_node(index, mbist.REG_STATUS, 2)
    case.out.wait_drain(8000)
    assert any(run.failing for run in cut.values())
    assert all(runs[index].tested != cut[index].tested for index in members[:-1])
    return case


def scan_abort_case(build):
    case = rc.RepairScenario(f"scan_abort_{build.name}", build, [0] * build.tiles,
                             "a scan stream cut by its completion timeout while its nodes drain, then reopened",
                             1915, 400000)
    case.boot_fields({})
    case.finish_boot(check_table=False)
    case.budget(FULL_BUDGET)
    case.configure_nodes(case.everything(), fail_limit=16, offset=4, multicast=True)
    case.out.wait_drain(4000)
    rect = pk.Rect(0, 0, 3, 1, pk.TYPE_ANY)
    members = case.chip.members(rect)

    # Expire the timeout while the nodes still hold up to two packets at divisor 16
    number = 56
    spec = case.make_stream(number, rect, patterns=4, divisor=16, window=64, fails=0)
    for index in members:
        case.out.tile_mode(index, cf.TILE_UNCHECKED)
    case.out.expect_egress(pk.stream_event(number, pk.EVENT_ADMITTED))
    case.out.expect_egress(pk.stream_event(number, pk.EVENT_ERROR))
    case.out.expect_credits(number, len(spec.data_packets()))
    case.out.apb_write(rg.STREAM_TIMEOUT, 1)
    case.send_stream(spec)
    case.out.wait_event(number, pk.EVENT_ERROR, case.stream_cycles(spec))

    # Released once every node has answered, without another event
    state_word = rg.stream_word(number, rg.STREAM_STATE)
    case.out.apb_poll(state_word, STATE_HELD | STATE_MASK, STATE_ERROR, 4000)
    case.out.wait_drain(4000)
    case.out.apb_read(state_word, STATE_ERROR | rg.STATE_CLOSED | rg.STATE_END_SENT,
                      STATE_WORD_MASK)
    case.out.apb_read(rg.ADMITTED_WEIGHT, 0, 0xFFFF)
    for index in members:
        case.out.tile_mode(index, cf.TILE_CHECKED)

    # The same number runs a whole stream on the same tiles. The cut leaves the chains in a
    # state the model does not follow, so this stream loads them without compare.
    case.out.apb_write(rg.STREAM_TIMEOUT, DEFAULT_TIMEOUT)
    spec = case.make_stream(number, rect, patterns=2, divisor=4, window=64, fails=0, compare=0)
    sequence, results = case.expect_stream(spec)
    case.expect_fails(spec, results)
    case.send_stream(spec)
    case.out.wait_drain(case.stream_cycles(spec))
    case.check_stream_stats(spec, results)
    return case


def start_mbist(case, number, rect, program):
    """Expectations and OPEN of one MBIST stream; returns the model runs."""
    runs = {}
    for index in case.chip.members(rect):
        runs[index] = ra.run_tile(case.memories[index], program, case.control_enable[index],
                                  case.chains[index])
        set_run_registers(case, index, runs[index])
        case.out.expect_readback(index, rc.READBACK_SHIFTS)
    case.out.expect_egress(pk.stream_event(number, pk.EVENT_ADMITTED))
    case.out.expect_egress(pk.stream_event(number, pk.EVENT_DONE))
    case.out.packet(pk.open_command(number, rect, mode=pk.MODE_MBIST, weight=1, capture_window=0,
                                    shift_count=0), cf.PKT_OPEN)
    case.out.packet(pk.close_command(number, rect))
    return runs


def core_reset_case(build):
    case = rc.RepairScenario(f"core_reset_mbist_{build.name}", build, [0] * build.tiles,
                             "core resets in mid-MBIST and in mid-programming, each with an access in the first cycle after it",
                             1913, 1200000)
    rect = pk.Rect(0, 0, 1, 1, pk.TYPE_ANY)
    members = case.chip.members(rect)
    program = rc.prepare_mbist(case, rect)
    layouts = {index: dict(case.memories[index].geometries) for index in members}

    # Reset while every engine is inside its memories, then read a register in the first cycle
    case.out.apb_write(rg.STREAM_TIMEOUT, 2 * DEFAULT_TIMEOUT)
    number = 53
    for index in members:
        case.out.expect_readback(index, rc.READBACK_SHIFTS)
    case.out.expect_egress(pk.stream_event(number, pk.EVENT_ADMITTED))
    case.out.packet(pk.open_command(number, rect, mode=pk.MODE_MBIST, weight=1, capture_window=0,
                                    shift_count=0), cf.PKT_OPEN)
    case.out.packet(pk.close_command(number, rect))
    case.out.wait_event(number, pk.EVENT_ADMITTED, 4000)
    shortest = min(engine_cycles(program, layouts[index])[1] for index in members)
    case.out.idle(START_CYCLES + 200)
    assert START_CYCLES + 200 + 300 < shortest
    case.out.abandon()
    case.boot_fields({}, reset_flags=cf.RESET_APB_FIRST, apb_addr=rg.STREAM_TIMEOUT,
                     apb_value=DEFAULT_TIMEOUT)
    case.finish_boot(check_table=False)

    # No engine runs after the reset, and the signatures and program are back at reset values
    for index in members:
        case.out.tile_mode(index, cf.TILE_IDLE)
    case.out.idle(2000)
    for index in members:
        case.out.tile_mode(index, cf.TILE_CHECKED)
        case.read_signature(index)
        case.chip.registers[index][mbist.REG_CONTROL] = 1
        case.read_node(index, mbist.REG_CONTROL, 1)
    case.out.apb_read(rg.stream_word(number, rg.STREAM_STATE), 0, STATE_WORD_MASK)
    case.out.wait_drain(8000)

    # Program again and run the whole stream
    case.budget(FULL_BUDGET)
    for index in members:
        case.write_geometry(index)
    case.write_program(rect, program, case.control_enable)
    case.out.wait_drain(8000)
    runs = case.run_mbist(number, rect, program)
    assert any(run.failing for run in runs.values())
    rc.signatures_twice(case, rect)

    # Program a session with long pulses, reset in mid-session and start again at once
    start = rc.program_then_cut(case)
    merged, _, walk = case.boot_image(reset_flags=cf.RESET_APB_FIRST | cf.RESET_APB_WRITE,
                                      apb_addr=rg.PROG_CONTROL, apb_value=rg.PROG_START)
    assert walk["truncated"] and len(walk["sessions"]) == 1
    case.finish_boot(check_table=False)

    # The start in the first cycle came before the walk ended and was refused
    unblocked = rg.PROG_STATUS_MASK & ~rg.PROG_BLOCKED
    case.out.apb_read(rg.PROG_STATUS, rg.PROG_DONE | rg.PROG_REFUSED | rg.prog_cause(CAUSE_WALK),
                      unblocked)
    case.out.apb_read(rg.PROG_STATUS, rg.PROG_BLOCKED, rg.PROG_BLOCKED)
    case.out.fuse_compare(start, [fuse.MARKER << 24])
    return case


def tap_reset_traffic_case(build):
    case = rc.RepairScenario(f"tap_reset_traffic_{build.name}", build, [0] * build.tiles,
                             "trst_n in mid-boot, mid-stream, mid-MBIST and mid-programming, each with a TAP access after it",
                             1914, 1500000)
    chip_id = rg.ID_SMALL if build.name == "small" else rg.ID_LARGE
    rect = pk.Rect(0, 0, 1, 1, pk.TYPE_ANY)

    age_limit = [AGE_LIMIT_RESET]
    probe = build.tiles - 1

    # Read a register on APB and a node on AXI4-Stream in the first cycle after trst_n, then
    # use the TAP
    def tap_reset_and_access(value):
        tx, ty = case.coords(probe)
        tag = case.next_tag()
        case.out.expect_egress(pk.read_data(tx, ty, tag, nw.NODE_ID,
                                            [case.chip.read_register(probe, nw.NODE_ID)]))
        case.out.tap_reset(cf.TAP_RESET_TRST, cycles=3, apb_addr=rg.AGE_LIMIT,
                           apb_expected=age_limit[0],
                           packet=pk.unicast_read(tx, ty, nw.NODE_ID, 1, tag))
        tc.tap_read(case, rg.ID, chip_id)
        tc.tap_write(case, rg.AGE_LIMIT, value)
        case.out.apb_read(rg.AGE_LIMIT, value)
        age_limit[0] = value

    # Boot an image that repairs memories the MBIST runs leave alone
    exclude = [tile * mbist.MEMORIES + memory for tile in range(build.tiles)
               for memory in range(8)]
    fields, _ = rc.random_fields(case.rng, build.tiles, 8, exclude)
    case.load_image(fuse.session_words(fields, build.tiles))
    merged, flags, walk = case.boot_image()
    assert merged == fields and not flags
    case.out.idle(200)
    tap_reset_and_access(0x11)
    case.finish_boot(check_table=False)
    case.budget(FULL_BUDGET)

    # A scan stream through AXI4-Stream
    case.configure_nodes(case.everything(), fail_limit=16, offset=4, multicast=True)
    case.out.wait_drain(4000)
    spec = case.make_stream(54, pk.Rect(0, 0, build.grid - 1, 1, pk.TYPE_ANY), patterns=8,
                            divisor=4, window=64, fails=3)
    sequence, results = case.expect_stream(spec)
    case.expect_fails(spec, results)
    case.out.packet(spec.open_packet(), cf.PKT_OPEN | cf.PKT_QUEUE)
    for packet in spec.data_packets():
        case.out.packet(packet, cf.PKT_QUEUE)
    case.out.packet(spec.close_packet(), cf.PKT_QUEUE)
    case.out.idle(400)
    tap_reset_and_access(0x12)
    case.out.wait_drain(case.stream_cycles(spec))
    case.check_stream_stats(spec, results)

    # An MBIST stream
    layouts = {}
    enables = {}
    for index in case.chip.members(rect):
        layout = {memory: (geometry, cell_faults(case.rng, geometry, 2))
                  for memory, geometry in EARLY.items()}
        wide = mbist.Geometry(40, 1, 400)
        layout[LATE_MEMORY] = (wide, cell_faults(case.rng, wide, 2))
        case.configure_memories(index, layout)
        layouts[index] = layout
        enables[index] = sum(1 << memory for memory in layout)
    case.set_enables(enables)
    program = mbist.march_c_minus(mbist.ROW_STRIPE)
    case.write_program(rect, program, enables)
    case.out.wait_drain(8000)
    runs = start_mbist(case, 55, rect, program)
    case.out.idle(1500)
    tap_reset_and_access(0x13)
    case.out.wait_drain(40000)
    check_done_sums(case, 55, runs, rg.STATE_DONE | rg.STATE_CLOSED | rg.STATE_END_SENT)
    rc.signatures_twice(case, rect)
    assert any(run.failing for run in runs.values())

    # A programmed session
    case.fuse_timing(rc.PULSE_WIDTH)
    case.program_session(during=lambda: (case.out.idle(300), tap_reset_and_access(0x14)))
    merged, flags, walk = case.boot_image()
    assert len(walk["sessions"]) == 2
    case.finish_boot(check_table=False)
    case.out.apb_read(rg.AGE_LIMIT, AGE_LIMIT_RESET)
    return case


def reset_open_case(build):
    grid = build.grid
    types = [(build.coords(index)[0] + build.coords(index)[1] // 2) % 4
             for index in range(build.tiles)]
    case = Scenario(f"reset_open_{build.name}", build, types,
                    "an OPEN in the first cycle after the core reset, admitted after repair-done",
                    1916, 400000)

    # One tile type over a band of rows, so that the tile set needs the loaded tile table
    rect = pk.Rect(0, 0, grid - 1, min(grid - 1, 3), 1)
    spec = case.make_stream(3, rect, patterns=3, divisor=4, window=96, weight=3, fails=3)
    weight = case.chip.stream_weight(spec)
    assert 0 < len(case.chip.members(rect)) < grid * (rect.ty1 + 1)

    # Open in the first cycle; the stream waits in the table until repair-done
    case.boot()
    sequence, results = case.expect_stream(spec)
    case.expect_fails(spec, results)
    case.out.packet(spec.open_packet(), cf.PKT_OPEN | cf.PKT_RESET_EDGE)
    case.out.apb_poll(rg.stream_word(spec.number, rg.STREAM_STATE), STATE_MASK, STATE_QUEUED,
                      OPEN_DECODE_CYCLES)
    case.out.apb_read(rg.STATUS, 0, rg.STATUS_REPAIR_DONE)
    for packet in spec.data_packets():
        case.out.packet(packet, cf.PKT_QUEUE)
    case.out.packet(spec.close_packet(), cf.PKT_QUEUE)

    # Admitted after repair-done with the weight of its tile set
    case.out.apb_poll(rg.STATUS, rg.STATUS_REPAIR_DONE, rg.STATUS_REPAIR_DONE, BOOT_TIMEOUT)
    case.out.wait_event(spec.number, pk.EVENT_ADMITTED, BOOT_TIMEOUT)
    case.out.apb_read(rg.ADMITTED_WEIGHT, weight, 0xFFFF)
    case.out.wait_drain(case.stream_cycles(spec))
    for index in range(build.tiles):
        case.out.apb_read(rg.TILE_WINDOW + 4 * index, rg.tile_entry(types[index]),
                          rg.TILE_ENTRY_MASK)
    case.check_stream_stats(spec, results)
    return case


CASES = {
    "mbist_abort": mbist_abort_case,
    "scan_abort": scan_abort_case,
    "core_reset_mbist": core_reset_case,
    "tap_reset_traffic": tap_reset_traffic_case,
    "reset_open": reset_open_case,
}

BUILD_LIST = {
    "mbist_abort": ["small", "large"],
    "scan_abort": ["small"],
    "core_reset_mbist": ["small"],
    "tap_reset_traffic": ["small"],
    "reset_open": ["small", "large"],
}
