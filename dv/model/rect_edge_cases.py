# Multicast rectangles at the edges of the build

import casefile as cf
import network as nw
import packets as pk
import registers as rg
from scenario import Scenario

SCRATCH_BASE = 0x5CA70000


def mixed_types(build):
    return [(build.coords(index)[0] + build.coords(index)[1] // 2) % 4 for index in range(build.tiles)]


def causes(build, rect):
    """Ingress causes of a rectangle by the specification: outside the build, unordered."""
    grid = build.grid
    outside = any(value >= grid for value in (rect.tx0, rect.ty0, rect.tx1, rect.ty1))
    unordered = rect.tx0 > rect.tx1 or rect.ty0 > rect.ty1
    return outside, unordered


def bad_rects(build):
    last = build.grid - 1
    rects = []

    # Add rectangles outside the build, in order
    if build.grid < 16:
        beyond = build.grid
        rects += [
            pk.Rect(beyond, 0, beyond, last),
            pk.Rect(15, 0, 15, 0),
            pk.Rect(0, beyond, last, beyond),
            pk.Rect(0, 15, 0, 15),
            pk.Rect(0, 0, beyond, last),
            pk.Rect(0, 0, last, beyond),
            pk.Rect(last, last, beyond, beyond),
            pk.Rect(0, 0, 15, 15),
            pk.Rect(beyond, beyond, 15, 15),
        ]

    # Add unordered rectangles inside the build
    rects += [
        pk.Rect(last, 0, 0, last),
        pk.Rect(1, 0, 0, 0),
        pk.Rect(last, last, last - 1, last),
        pk.Rect(0, last, last, 0),
        pk.Rect(0, 1, 0, 0),
        pk.Rect(last, last, 0, 0),
        pk.Rect(last, 0, 0, 0, 1),
    ]

    # Add rectangles both outside and unordered
    if build.grid < 16:
        beyond = build.grid
        rects += [
            pk.Rect(beyond, 0, last, last),
            pk.Rect(15, 0, 0, 0),
            pk.Rect(0, 15, last, 0),
            pk.Rect(beyond + 1, 0, beyond, 0),
        ]
    return rects


def good_rects(build):
    last = build.grid - 1
    return [
        pk.Rect(0, 0, 0, 0),
        pk.Rect(last, 0, last, 0),
        pk.Rect(0, last, 0, last),
        pk.Rect(last, last, last, last),
        pk.Rect(0, 0, last, last),
        pk.Rect(0, 0, last, 0),
        pk.Rect(0, last, last, last),
        pk.Rect(0, 0, 0, last),
        pk.Rect(last, 0, last, last),
        pk.Rect(last - 1, 0, last, last, 2),
    ]


class Counts:
    """Expected ingress error counts, with the packets that may go to either of two counters."""

    def __init__(self):
        self.coord = 0
        self.rect = 0
        self.either = 0

    def add(self, outside, unordered):
        if outside and unordered:
            self.either += 1
        elif outside:
            self.coord += 1
        else:
            self.rect += 1

    def check(self, case):
        if self.either:
            case.out.apb_read_sum([rg.ERR_BAD_COORD, rg.ERR_BAD_RECT],
                                  self.coord + self.rect + self.either)
        else:
            case.out.apb_read(rg.ERR_BAD_COORD, self.coord)
            case.out.apb_read(rg.ERR_BAD_RECT, self.rect)
        for addr in rg.ERROR_COUNTERS:
            if addr not in (rg.ERR_BAD_COORD, rg.ERR_BAD_RECT):
                case.out.apb_read(addr, 0)

    def clear(self, case):
        case.out.apb_write(rg.ERR_BAD_COORD, 0)
        case.out.apb_write(rg.ERR_BAD_RECT, 0)
        self.__init__()


def read_all_scratch(case):
    for index in range(case.build.tiles):
        case.read_node(index, nw.NODE_SCRATCH)
    case.out.wait_drain(20000)


def rect_edges_case(build):
    case = Scenario(f"rect_edges_{build.name}", build, mixed_types(build),
                    "multicast rectangles outside the build, unordered, at every corner and edge",
                    1701, 900000)
    case.boot()
    case.finish_boot(check_table=False)
    case.budget(0xFFFF)
    case.configure_nodes(case.everything(), fail_limit=16, offset=4)
    case.out.wait_drain(4000)
    counts = Counts()
    drop = cf.PKT_NO_STALL

    # Send multicast writes to bad rectangles and read the counters after each
    for position, rect in enumerate(bad_rects(build)):
        outside, unordered = causes(build, rect)
        assert not case.chip.rect_valid(rect)
        case.out.packet(pk.multicast_write(rect, nw.NODE_SCRATCH, [SCRATCH_BASE + position]), drop)
        counts.add(outside, unordered)
        counts.check(case)
    counts.clear(case)
    read_all_scratch(case)

    # Send OPEN and CLOSE with bad rectangles, then run the stream they name
    spec = case.make_stream(9, pk.Rect(0, 0, 1, 0), patterns=2, shift_count=12, divisor=4,
                            window=64, fails=1)
    for rect in bad_rects(build):
        case.out.packet(pk.open_command(9, rect), drop)
        counts.add(*causes(build, rect))
    counts.check(case)
    counts.clear(case)
    sequence, results = case.expect_stream(spec)
    case.expect_fails(spec, results)
    case.out.packet(spec.open_packet(), cf.PKT_OPEN)
    for rect in bad_rects(build):
        case.out.packet(pk.close_command(9, rect), drop)
        counts.add(*causes(build, rect))

    # Send two data packets with bad rectangles, within the stream's four credits
    for rect in bad_rects(build)[:2]:
        case.out.packet(pk.make_packet(pk.CLASS_SCAN, rect.addressing(), 9, [0x12345678]), drop)
        counts.add(*causes(build, rect))
    for packet in spec.data_packets():
        case.out.packet(packet, cf.PKT_WAIT_CREDIT)
    case.out.packet(spec.close_packet())
    case.out.wait_drain(case.stream_cycles(spec))
    case.check_stream_stats(spec, results)
    counts.check(case)
    counts.clear(case)

    # Write at every corner and edge and read back every tile
    for position, rect in enumerate(good_rects(build)):
        assert case.chip.rect_valid(rect)
        value = SCRATCH_BASE + 0x100 + position
        case.out.packet(pk.multicast_write(rect, nw.NODE_SCRATCH, [value]))
        case.chip.multicast_write(rect, nw.NODE_SCRATCH, [value])
        case.out.wait_drain(4000)
        read_all_scratch(case)

    # Run a stream over every corner and edge, with strobes checked at every tile
    for position, rect in enumerate(good_rects(build)):
        spec = case.make_stream(20 + position, rect, patterns=2, shift_count=10, divisor=4,
                                window=64, fails=1)
        sequence, results = case.expect_stream(spec)
        case.expect_fails(spec, results)
        case.send_stream(spec)
        case.out.wait_drain(case.stream_cycles(spec))
        case.check_stream_stats(spec, results)

    # Check that nothing else was counted
    counts.check(case)
    return case


CASES = {
    "rect_edges": rect_edges_case,
}

BUILD_LIST = {"rect_edges": ["small", "large"]}
