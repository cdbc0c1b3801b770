# Decrease bound and utilization mix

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
    case.configure_nodes(case.everything(), fail_limit=0, multicast=True)
    assert budget_cases.response_bound(case, specs) == 0

    # A fail limit of 3 in every node adds three flits for each of 768 entries
    case.configure_nodes(case.everything(), fail_limit=3, multicast=True)
    assert budget_cases.response_bound(case, specs) == 2304


def test_drain_of_a_slow_stream_with_windows():
    case = Scenario("drain", nw.LARGE, [0] * nw.LARGE.tiles, "drain", 1, 1000)
    spec = case.make_stream(1, pk.Rect(0, 12, 15, 15, pk.TYPE_ANY), patterns=1, divisor=16,
                            window=64)
    # 19 records of 24 bits at divisor 16, and one window for them at a shift count of 38
    assert budget_cases.drain_cycles(spec) == 19 * 16 + 64
    assert budget_cases.hop_count(nw.LARGE, nw.LARGE.index(15, 15)) == 14


def test_response_term_from_fail_limits_and_closed_streams():
    case = Scenario("responses", nw.LARGE, [0] * nw.LARGE.tiles, "responses", 1, 1000)
    case.configure_nodes(case.everything(), fail_limit=3, multicast=True)
    compare = case.make_stream(1, pk.Rect(0, 0, 15, 1, pk.TYPE_ANY), patterns=2, divisor=4)
    load_only = case.make_stream(2, pk.Rect(0, 2, 3, 2, pk.TYPE_ANY), patterns=1, divisor=4,
                                 fmt=pk.FORMAT_LOAD_ONLY)
    # Three entries on each of 32 tiles, none from load-only records, six flits per done response
    assert budget_cases.response_bound(case, [compare, load_only]) == 3 * 3 * 32
    assert budget_cases.response_bound(case, [compare], [load_only], 5) == 3 * 3 * 32 + 6 * 4 + 5


def test_fail_term_limited_by_record_slots():
    case = Scenario("slots", nw.SMALL, [0] * nw.SMALL.tiles, "slots", 1, 1000)
    case.configure_nodes(case.everything(), fail_limit=0xFFFF, multicast=True)
    spec = case.make_stream(1, pk.Rect(0, 0, 0, 0, pk.TYPE_ANY), patterns=1, shift_count=10,
                            divisor=4, window=0)
    # Ten 24-bit records pack into eight words, which hold ten whole records
    assert budget_cases.fail_entry_limit(case, spec) == 10


def test_utilization_mix_groups():
    case = Scenario("mix", nw.LARGE, [0] * nw.LARGE.tiles, "mix", 1961, 1000)
    case.boot()
    specs = budget_cases.mix_groups(case, budget_cases.MIX_WORDS)
    assert len(specs) == budget_cases.GROUPS
    for spec in specs:
        assert 1 <= len(case.chip.members(spec.rect)) <= 4
        assert 4 <= case.chip.stream_weight(spec) <= 24
        assert 36 <= len(spec.records) <= 96 and len(spec.records) % 4 == 0
        assert spec.divisor == 4 and spec.capture_window == 0 and spec.patterns == 1
