# Decrease bound of the stream control chapter

import budget_cases
import network as nw
import packets as pk
from scenario import Scenario


def test_bound_of_the_chapter_example():
    # Three compare streams at divisor 4 over the 256 tiles, shift count 100, no window
    case = Scenario("bound", nw.LARGE, [0] * nw.LARGE.tiles, "bound example", 1, 1000)
    rows = [(0, 4), (5, 9), (10, 15)]
    specs = [case.make_stream(number, pk.Rect(0, low, 15, high, pk.TYPE_ANY), patterns=1,
                              shift_count=100, divisor=4, window=0)
             for number, (low, high) in enumerate(rows)]
    assert budget_cases.decrease_bound(nw.LARGE, case.chip, specs) == 473


def test_drain_of_a_slow_stream_with_windows():
    case = Scenario("drain", nw.LARGE, [0] * nw.LARGE.tiles, "drain", 1, 1000)
    spec = case.make_stream(1, pk.Rect(0, 12, 15, 15, pk.TYPE_ANY), patterns=1, divisor=16,
                            window=64)
    # 19 records of 24 bits at divisor 16, and one window for them at a shift count of 38
    assert budget_cases.drain_cycles(spec) == 19 * 16 + 64
    assert budget_cases.hop_count(nw.LARGE, nw.LARGE.index(15, 15)) == 14
