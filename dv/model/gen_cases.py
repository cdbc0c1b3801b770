#!/usr/bin/env python3
# Top-level test case generator

import argparse
import pathlib
import sys

import budget_cases
import casefile as cf
import hazard_cases
import hold_cases
import length_cut_cases
import network as nw
import packets as pk
import random_cases
import rect_edge_cases
import registers as rg
import repair_cases
import reset_cases
import reset_state_cases
import reset_value_cases
import sram_case
import stream_rule_cases
import tap_cases
import tap_core_reset_cases
from scenario import LOST_STROBE_LIMIT_PPM, Scenario

BRIDGE_BUFFER_WORDS = 16

# Capture stagger period from reset, and the cycles from a capture request to the synchronized
# acknowledge with the tile model's delay of 4 (request flop, delay, acknowledge edge and the
# two-flop synchronizer). A window of their sum captures in every pattern.
RESET_CAPTURE_PERIOD = 2
CAPTURE_ACK_CYCLES = 9
CASE_DIR = pathlib.Path(__file__).resolve().parents[1] / "tests" / "cases"


def mixed_types(build):
    # Four types in bands of columns, so that a type filter selects a ragged set
    return [(build.coords(index)[0] + build.coords(index)[1] // 2) % 4 for index in range(build.tiles)]


def boot_case(build):
    case = Scenario(f"boot_{build.name}", build, mixed_types(build),
                    "repair boot from a blank fuse array", 101, 60000)
    case.boot()
    case.out.apb_read(rg.STATUS, 0, rg.STATUS_REPAIR_DONE)
    case.out.apb_read(rg.ID, rg.ID_SMALL if build.name == "small" else rg.ID_LARGE)
    case.finish_boot()
    for addr in rg.ERROR_COUNTERS:
        case.out.apb_read(addr, 0)
    for index in sorted({0, build.tiles - 1, build.tiles // 2 + 1}):
        case.read_node(index, nw.NODE_ID)
    case.out.wait_drain(4000)
    return case


def multicast_case(build):
    grid = build.grid
    case = Scenario(f"multicast_{build.name}", build, mixed_types(build),
                    "multicast streams over rectangles and tile types, and a one-tile stream",
                    202, 400000)
    case.boot()
    case.finish_boot(check_table=False)
    case.budget(0xFFFF)
    everything = case.everything()
    case.configure_nodes(everything, fail_limit=16, offset=4, multicast=True)

    # Stagger capture offsets over one rectangle, acknowledged
    rect = pk.Rect(0, 0, 2, 1, pk.TYPE_ANY)
    for position, index in enumerate(case.chip.members(rect)):
        case.write_node(index, nw.NODE_CAPTURE_OFFSET, [2 + 6 * position], ack=True)
    case.out.wait_drain(4000)

    # Rectangle with every type
    spec = case.make_stream(3, rect, patterns=4, divisor=4, window=96, fails=3)
    sequence, results = case.expect_stream(spec)
    case.expect_fails(spec, results)
    case.send_stream(spec)
    case.out.wait_drain(case.stream_cycles(spec))
    case.check_stream_stats(spec, results)

    # Type filter over the whole grid, ragged packets addressed elsewhere
    typed = pk.Rect(0, 0, grid - 1, grid - 1, 1)
    spec = case.make_stream(17, typed, patterns=3, shift_count=20, divisor=6, window=80, fails=2,
                            packet_sizes=[3, 7, 1, 5])
    sequence, results = case.expect_stream(spec)
    case.expect_fails(spec, results)
    case.send_stream(spec, data_rect=pk.Rect(0, 0, 0, 0, pk.TYPE_ANY))
    case.out.wait_drain(case.stream_cycles(spec))
    case.check_stream_stats(spec, results)

    # One tile
    single = pk.Rect(1, 1, 1, 1, pk.TYPE_ANY)
    spec = case.make_stream(40, single, patterns=3, divisor=2, window=64, fails=2)
    sequence, results = case.expect_stream(spec)
    case.expect_fails(spec, results)
    case.send_stream(spec)
    case.out.wait_drain(case.stream_cycles(spec))
    case.check_stream_stats(spec, results)

    # Load-only records over a typed sub-rectangle
    typed = pk.Rect(1, 0, grid - 1, grid - 1, 2)
    spec = case.make_stream(63, typed, patterns=2, divisor=8, window=64,
                            fmt=pk.FORMAT_LOAD_ONLY)
    sequence, results = case.expect_stream(spec)
    case.send_stream(spec)
    case.out.wait_drain(case.stream_cycles(spec))
    case.check_stream_stats(spec, results)

    # Compare-disabled stream over the same rectangle as the first
    spec = case.make_stream(4, rect, patterns=2, divisor=4, window=96, fails=4, compare=0)
    sequence, results = case.expect_stream(spec)
    case.send_stream(spec)
    case.out.wait_drain(case.stream_cycles(spec))
    case.check_stream_stats(spec, results)

    # Per-node counters of the first tile after its last stream
    first = case.chip.members(rect)[0]
    case.read_node(first, nw.NODE_SCRATCH)
    case.read_node(first, nw.NODE_ID)
    case.out.wait_drain(4000)
    return case


def concurrent_case(build):
    grid = build.grid
    case = Scenario(f"concurrent_{build.name}", build, mixed_types(build),
                    "disjoint streams admitted together and an overlapping stream that waits",
                    303, 400000)
    first, second, third = overlapping_streams(case)

    # Open all three and fill the waiting stream's credits before the admitted pair's data
    for spec in (first, second, third):
        case.out.packet(spec.open_packet(), cf.PKT_OPEN)
    third_packets = third.data_packets()
    for packet in third_packets[:nw.START_CREDITS]:
        case.out.packet(packet, cf.PKT_WAIT_CREDIT)
    send_interleaved(case, first, second)
    for packet in third_packets[nw.START_CREDITS:]:
        case.out.packet(packet, cf.PKT_WAIT_CREDIT)
    case.out.packet(third.close_packet())
    case.out.wait_drain(sum(case.stream_cycles(spec) for spec in (first, second, third)))
    for spec, results in case.stream_results:
        case.check_stream_stats(spec, results)
    return case


def credit_hold_case(build):
    case = Scenario(f"credit_hold_{build.name}", build, mixed_types(build),
                    "a data packet sent without credit for a stream that waits for admission",
                    313, 400000)
    first, second, third = overlapping_streams(case)
    for spec in (first, second, third):
        case.out.packet(spec.open_packet(), cf.PKT_OPEN)
    third_packets = third.data_packets()
    for packet in third_packets[:nw.START_CREDITS]:
        case.out.packet(packet, cf.PKT_WAIT_CREDIT)
    send_interleaved(case, first, second)

    # Packets past the credits wait in the bridge, and the first that does not fit in its
    # buffer is held at the port until the waiting stream is admitted after the longer one
    taken = 0
    held_marked = False
    for packet in third_packets[nw.START_CREDITS:]:
        if taken >= BRIDGE_BUFFER_WORDS and not held_marked:
            case.out.packet(packet, cf.PKT_HELD, second.number, pk.EVENT_DONE)
            held_marked = True
        else:
            case.out.packet(packet)
        taken += len(packet.words)
    assert held_marked
    case.out.packet(third.close_packet())
    case.out.wait_drain(sum(case.stream_cycles(spec) for spec in (first, second, third)))
    return case


def overlapping_streams(case):
    grid = case.build.grid
    case.boot()
    case.finish_boot(check_table=False)
    case.budget(0xFFFF)
    case.configure_nodes(case.everything(), fail_limit=16, offset=4)
    case.out.wait_drain(2000)

    half = grid // 2
    left = pk.Rect(0, 0, half - 1, grid - 1, pk.TYPE_ANY)
    right = pk.Rect(half, 0, grid - 1, grid - 1, pk.TYPE_ANY)
    middle = pk.Rect(half - 1, 1, half, 2, pk.TYPE_ANY)
    first = case.make_stream(10, left, patterns=3, divisor=4, window=96, fails=2)
    second = case.make_stream(11, right, patterns=8, divisor=4, window=96, fails=2)
    case.stream_results = []
    for spec in (first, second):
        sequence, results = case.expect_stream(spec)
        case.expect_fails(spec, results)
        case.stream_results.append((spec, results))

    # The overlapping stream runs on the tile states left by the first two
    third = case.make_stream(12, middle, patterns=4, divisor=4, window=96, fails=2)
    plan = nw.Admission(case.chip, 0xFFFF).plan([first, second, third])
    assert plan == {10: [], 11: [], 12: [10, 11]}
    sequence, results = case.expect_stream(third)
    case.expect_fails(third, results)
    case.stream_results.append((third, results))

    case.out.expect_order(10, pk.EVENT_ADMITTED, 11, pk.EVENT_DONE)
    case.out.expect_order(11, pk.EVENT_ADMITTED, 10, pk.EVENT_DONE)
    case.out.expect_order(10, pk.EVENT_DONE, 12, pk.EVENT_ADMITTED)
    case.out.expect_order(11, pk.EVENT_DONE, 12, pk.EVENT_ADMITTED)
    return first, second, third


def send_interleaved(case, first, second):
    first_packets = first.data_packets()
    second_packets = second.data_packets()
    for position in range(max(len(first_packets), len(second_packets))):
        for packets in (first_packets, second_packets):
            if position < len(packets):
                case.out.packet(packets[position], cf.PKT_WAIT_CREDIT)
    case.out.packet(first.close_packet())
    case.out.packet(second.close_packet())


def errors_case(build):
    grid = build.grid
    case = Scenario(f"errors_{build.name}", build, mixed_types(build),
                    "malformed ingress packets, reserved tags, bad commands and data without a stream",
                    404, 200000)
    case.boot()
    case.finish_boot(check_table=False)
    case.budget(0xFFFF)
    case.configure_nodes(case.everything(), fail_limit=16, offset=4)
    case.out.wait_drain(2000)
    counts = {addr: 0 for addr in rg.ERROR_COUNTERS}
    drop = cf.PKT_NO_STALL

    # Length field against TLAST
    early = pk.unicast_write(1, 0, nw.NODE_SCRATCH, [0x11111111, 0x22222222, 0x33333333])
    case.out.raw_packet(early.words[:2], drop)
    late = pk.unicast_write(1, 0, nw.NODE_SCRATCH, [0x44444444])
    case.out.raw_packet(late.words + [0x55555555, 0x66666666], drop)
    counts[rg.ERR_BAD_LENGTH] += 2

    # A read of eight words cannot be answered in one packet
    case.out.packet(pk.unicast_read(1, 0, nw.NODE_ID, 8, 2), drop)
    counts[rg.ERR_BAD_LENGTH] += 1

    # Classes a tester may not send
    for pkt_class in (pk.CLASS_REPAIR, pk.CLASS_RESPONSE, pk.CLASS_SPARE):
        words = [pk.header(pkt_class, 1, pk.unicast_addressing(0, 0, 0), 0), 0x12345678]
        case.out.raw_packet(words, drop)
        counts[rg.ERR_BAD_CLASS] += 1

    # Coordinates and rectangles
    if grid < 16:
        case.out.packet(pk.unicast_read(grid, 0, nw.NODE_ID, 1, 3), drop)
        case.out.packet(pk.multicast_write(pk.Rect(0, 0, grid, 1, pk.TYPE_ANY), nw.NODE_SCRATCH,
                                           [0x77]), drop)
        counts[rg.ERR_BAD_COORD] += 2
    case.out.packet(pk.multicast_write(pk.Rect(2, 0, 1, 1, pk.TYPE_ANY), nw.NODE_SCRATCH, [0x78]),
                    drop)
    case.out.packet(pk.multicast_write(pk.Rect(0, 2, 1, 1, pk.TYPE_ANY), nw.NODE_SCRATCH, [0x79]),
                    drop)
    counts[rg.ERR_BAD_RECT] += 2

    # Reserved tags on a read and an acknowledged write
    case.out.packet(pk.unicast_read(0, 0, nw.NODE_ID, 1, 40), drop)
    case.out.packet(pk.unicast_write(0, 0, nw.NODE_SCRATCH, [0x7A], 33, ack=True), drop)
    counts[rg.ERR_BAD_TAG] += 2

    # An unacknowledged write may use any tag
    target = build.index(1, 1)
    case.out.packet(pk.unicast_write(1, 1, nw.NODE_SCRATCH, [0xCAFE0001], 45))
    case.chip.write_register(target, nw.NODE_SCRATCH, 0xCAFE0001)

    # Data for a stream that is not open
    orphan = pk.make_packet(pk.CLASS_SCAN, case.everything().addressing(), 20, [1, 2, 3])
    case.out.packet(orphan, drop)
    counts[rg.ERR_NO_STREAM] += 1

    # Bad commands around a stream that runs to the end
    rect = pk.Rect(0, 0, 1, 0, pk.TYPE_ANY)
    spec = case.make_stream(5, rect, patterns=2, divisor=4, window=96, fails=1)
    sequence, results = case.expect_stream(spec)
    case.expect_fails(spec, results)
    unknown = pk.make_packet(pk.CLASS_STREAM, rect.addressing(), 6,
                             [pk.stream_word0(3), pk.stream_word1(96, 38)])
    case.out.packet(unknown, drop)
    case.out.packet(spec.open_packet(), cf.PKT_OPEN)
    case.out.expect_egress(pk.stream_event(5, pk.EVENT_REJECTED))
    second_open = pk.open_command(5, pk.Rect(2, 2, 3, 3, pk.TYPE_ANY), shift_count=20)
    case.out.packet(second_open, drop)
    case.out.expect_egress(pk.stream_event(8, pk.EVENT_REJECTED))
    case.out.packet(pk.open_command(8, rect, divisor=17), drop)
    case.out.packet(pk.close_command(9, rect), drop)
    counts[rg.ERR_BAD_COMMAND] += 4
    for packet in spec.data_packets():
        case.out.packet(packet, cf.PKT_WAIT_CREDIT)
    case.out.packet(spec.close_packet())

    # Data after the close has no stream to go to
    late_data = pk.make_packet(pk.CLASS_SCAN, rect.addressing(), 5, [0xFFFFFFFF])
    case.out.packet(late_data, drop)
    counts[rg.ERR_NO_STREAM] += 1
    case.out.wait_drain(case.stream_cycles(spec))
    case.check_stream_stats(spec, results)

    # Traffic still flows, and every counter moved by its own cases only
    case.read_node(target, nw.NODE_SCRATCH)
    case.out.wait_drain(4000)
    for addr, count in counts.items():
        case.out.apb_read(addr, count)
    case.out.apb_read(rg.UNMAPPED, 0, 0, slverr=1)
    return case


def backpressure_case(build):
    case = Scenario(f"backpressure_{build.name}", build, mixed_types(build),
                    "egress backpressure during fail logging and register reads", 505, 600000)
    case.boot()
    case.finish_boot(check_table=False)
    case.budget(0xFFFF)
    everything = case.everything()
    case.configure_nodes(everything, fail_limit=6, offset=4)
    for index in range(build.tiles):
        case.write_node(index, nw.NODE_SCRATCH, [0x0AC00000 + index])
    case.out.wait_drain(4000)
    case.out.apb_read_save(rg.ERR_EGRESS_DROP, 0)

    # Many failing slots on every tile while egress is mostly stalled
    spec = case.make_stream(7, everything, patterns=3, divisor=4, window=96, fails=12)
    sequence, results = case.expect_stream(spec)
    case.expect_fails(spec, results, cf.EGRESS_MAY_DROP)
    case.out.egress_ready(1, 15)
    case.out.packet(spec.open_packet(), cf.PKT_OPEN)
    packets = spec.data_packets()
    for position, packet in enumerate(packets):
        case.out.packet(packet, cf.PKT_WAIT_CREDIT)
        if position == 2:
            for index in range(0, build.tiles, max(1, build.tiles // 8)):
                case.read_node(index, nw.NODE_SCRATCH)
    case.out.packet(spec.close_packet())
    for index in range(1, build.tiles, max(1, build.tiles // 8)):
        case.read_node(index, nw.NODE_SCRATCH)
    case.out.wait_drain(case.stream_cycles(spec) * 4)
    case.out.egress_ready(1, 0)
    case.out.check_drops(rg.ERR_EGRESS_DROP, 0)
    case.check_stream_stats(spec, results, drops_counted=True)

    # Compare counts and overflows of every tile
    for index, result in results.items():
        tx, ty = case.coords(index)
        tag = case.next_tag()
        case.out.expect_egress(pk.read_data(tx, ty, tag, nw.NODE_FAILING_SLOTS,
                                            [result.failing_slots, result.overflows, 0,
                                             result.patterns]))
        case.out.packet(pk.unicast_read(tx, ty, nw.NODE_FAILING_SLOTS, 4, tag))
    case.out.wait_drain(8000)
    return case


def reset_case(build):
    case = Scenario(f"reset_{build.name}", build, mixed_types(build),
                    "stream opened in the first cycle after reset and a core reset in mid-traffic",
                    606, 400000)
    rect = pk.Rect(0, 0, build.grid - 1, 1, pk.TYPE_ANY)

    # Open a stream in the first cycle after reset; it waits for repair-done
    spec = case.make_stream(1, rect, patterns=2, divisor=4, window=96, fails=2)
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

    # Reset the core under a long stream, then read a counter in the first cycle after
    case.budget(0xFFFF)
    long_spec = case.make_stream(2, case.everything(), patterns=20, divisor=4, window=96, fails=0)
    case.expect_stream(long_spec)
    case.out.packet(long_spec.open_packet(), cf.PKT_OPEN)
    for packet in long_spec.data_packets()[:6]:
        case.out.packet(packet, cf.PKT_WAIT_CREDIT)
    case.out.idle(300)
    case.out.abandon()
    case.boot(reset_flags=cf.RESET_APB_FIRST, apb_addr=rg.ERR_NO_STREAM, apb_expected=0)
    case.finish_boot(check_table=False)

    # A fresh stream after the reset runs from cleared tiles
    case.budget(0xFFFF)
    spec = case.make_stream(2, rect, patterns=2, divisor=4, window=96, fails=2)
    sequence, results = case.expect_stream(spec)
    case.expect_fails(spec, results)
    case.send_stream(spec)
    case.out.wait_drain(case.stream_cycles(spec))
    case.check_stream_stats(spec, results)
    return case


def payload_case(build):
    case = Scenario(f"payload_{build.name}", build, mixed_types(build),
                    "register payload words with every value of the class bits", 909, 100000)
    case.boot()
    case.finish_boot(check_table=False)
    tiles = [build.index(1, 1), build.index(2, 1), build.index(0, 3), build.index(3, 0)]
    for pkt_class in range(8):
        value = (pkt_class << 29) | (7 << 26) | 0x00ABCD00 | pkt_class
        index = tiles[pkt_class % len(tiles)]
        case.write_node(index, nw.NODE_SCRATCH, [value], ack=True)
        case.out.wait_drain(2000)
        case.read_node(index, nw.NODE_SCRATCH)
        case.out.wait_drain(2000)

    # Multicast register write of one word, read back from inside and outside its rectangle
    rect = pk.Rect(1, 1, 1, 1, pk.TYPE_ANY)
    case.out.packet(pk.multicast_write(rect, nw.NODE_SCRATCH, [0x00001234]))
    case.chip.multicast_write(rect, nw.NODE_SCRATCH, [0x00001234])
    case.out.idle(200)
    case.read_node(build.index(0, 0), nw.NODE_SCRATCH)
    case.read_node(build.index(1, 1), nw.NODE_SCRATCH)
    case.out.wait_drain(2000)
    return case


def lost_strobe_case(build):
    case = Scenario(f"lost_strobe_{build.name}", build, [0] * build.tiles,
                    "one group of every tile at divisor 4, lost strobes measured", 707, 200000)
    case.boot()
    case.finish_boot(check_table=False)
    case.budget(0xFFFF)
    spec = case.make_stream(0, case.everything(), patterns=12, divisor=4, window=64, fails=0)
    sequence, results = case.expect_stream(spec)
    case.send_stream(spec)
    case.out.wait_drain(case.stream_cycles(spec))
    case.out.check_lost(sequence, LOST_STROBE_LIMIT_PPM)
    case.out.report_lost(rg.stream_word(0, rg.STREAM_SHIFT_SLOTS), rg.stream_word(0, rg.STREAM_LOST),
                         LOST_STROBE_LIMIT_PPM)
    case.check_stream_stats(spec, results)
    return case


def shared_hub_case(build, slow_divisor=16, fast_window=RESET_CAPTURE_PERIOD + CAPTURE_ACK_CYCLES,
                    name="shared_hub"):
    case = Scenario(f"{name}_{build.name}", build, [0] * build.tiles,
                    "a slow and a fast stream on two nodes of one hub, no lost strobes",
                    808, 200000)
    case.boot()
    case.finish_boot(check_table=False)
    case.budget(0xFFFF)
    last = build.grid - 1
    slow_rect = pk.Rect(last - 1, last - 1, last - 1, last - 1, pk.TYPE_ANY)
    fast_rect = pk.Rect(last, last - 1, last, last - 1, pk.TYPE_ANY)
    slow_records = 12 * 7 * 32 // 8
    fast_records = 120 * 7 * 32 // 24
    slow = case.make_stream(10, slow_rect, patterns=-(-slow_records // 100), shift_count=100,
                            divisor=slow_divisor, window=0, fmt=pk.FORMAT_LOAD_ONLY, compare=0,
                            record_count=slow_records)
    fast = case.make_stream(11, fast_rect, patterns=-(-fast_records // 200), shift_count=200,
                            divisor=2, window=fast_window, fails=0, mask_all=0,
                            record_count=fast_records)
    sequences = []
    for spec in (slow, fast):
        sequence, results = case.expect_stream(spec, offsets_checked=False)
        sequences.append(sequence)

    # Both streams open before any data; each packet goes as soon as its stream has credit
    for spec in (slow, fast):
        case.out.packet(spec.open_packet(), cf.PKT_OPEN | cf.PKT_QUEUE)
    slow_packets = slow.data_packets()
    fast_packets = fast.data_packets()
    for position in range(len(fast_packets)):
        if position % 10 == 0 and position // 10 < len(slow_packets):
            case.out.packet(slow_packets[position // 10], cf.PKT_QUEUE)
        case.out.packet(fast_packets[position], cf.PKT_QUEUE)
    for spec in (slow, fast):
        case.out.packet(spec.close_packet(), cf.PKT_QUEUE)
    case.out.wait_drain(case.stream_cycles(slow) + case.stream_cycles(fast))
    for sequence in sequences:
        case.out.check_lost(sequence, 1)
    for spec in (slow, fast):
        word = lambda index: rg.stream_word(spec.number, index)
        case.out.apb_read(word(rg.STREAM_SHIFT_SLOTS), len(spec.records))
        case.out.apb_read(word(rg.STREAM_LOST), 0)
        case.out.apb_read(word(rg.STREAM_FAILS), 0)
        case.out.apb_read(word(rg.STREAM_OVERFLOWS), 0)
        case.out.apb_read(word(rg.STREAM_CAPTURE_ERRORS), 0)
    return case


def shared_hub_variant_case(build):
    return shared_hub_case(build, slow_divisor=8, fast_window=0, name="shared_hub_variant")


CASES = {
    "boot": boot_case,
    "multicast": multicast_case,
    "concurrent": concurrent_case,
    "credit_hold": credit_hold_case,
    "errors": errors_case,
    "backpressure": backpressure_case,
    "reset": reset_case,
    "lost_strobe": lost_strobe_case,
    "payload": payload_case,
    "shared_hub": shared_hub_case,
    "shared_hub_variant": shared_hub_variant_case,
}

BUILD_LIST = {
    "boot": ["small", "large"],
    "multicast": ["small", "large"],
    "concurrent": ["small"],
    "credit_hold": ["small"],
    "errors": ["small"],
    "backpressure": ["small"],
    "reset": ["small"],
    "lost_strobe": ["large"],
    "payload": ["small", "large"],
    "shared_hub": ["large"],
    "shared_hub_variant": ["large"],
}


CASES.update(repair_cases.CASES)
BUILD_LIST.update(repair_cases.BUILD_LIST)
CASES.update(budget_cases.CASES)
BUILD_LIST.update(budget_cases.BUILD_LIST)
CASES.update(tap_cases.CASES)
BUILD_LIST.update(tap_cases.BUILD_LIST)
CASES.update(reset_cases.CASES)
BUILD_LIST.update(reset_cases.BUILD_LIST)
CASES.update(reset_state_cases.CASES)
BUILD_LIST.update(reset_state_cases.BUILD_LIST)
CASES.update(reset_value_cases.CASES)
BUILD_LIST.update(reset_value_cases.BUILD_LIST)
CASES.update(random_cases.CASES)
BUILD_LIST.update(random_cases.BUILD_LIST)
CASES.update(length_cut_cases.CASES)
BUILD_LIST.update(length_cut_cases.BUILD_LIST)
CASES.update(hazard_cases.CASES)
BUILD_LIST.update(hazard_cases.BUILD_LIST)
CASES.update(hold_cases.CASES)
BUILD_LIST.update(hold_cases.BUILD_LIST)
CASES.update(rect_edge_cases.CASES)
BUILD_LIST.update(rect_edge_cases.BUILD_LIST)
CASES.update(tap_core_reset_cases.CASES)
BUILD_LIST.update(tap_core_reset_cases.BUILD_LIST)
CASES.update(stream_rule_cases.CASES)
BUILD_LIST.update(stream_rule_cases.BUILD_LIST)


def generate_all():
    files = {}
    for name, builder in CASES.items():
        for build_name in BUILD_LIST[name]:
            case = builder(nw.BUILDS[build_name])
            files[f"{name}_{build_name}.hex"] = case.text()
    files.update(sram_case.generate())
    return files


def main():
    parser = argparse.ArgumentParser(description="Write the top-level test cases.")
    parser.add_argument("--out", type=pathlib.Path, default=CASE_DIR)
    args = parser.parse_args()
    args.out.mkdir(parents=True, exist_ok=True)
    for name, text in generate_all().items():
        (args.out / name).write_text(text)
        print(f"wrote {args.out / name} ({text.count(chr(10))} lines)")
    return 0


if __name__ == "__main__":
    sys.exit(main())
