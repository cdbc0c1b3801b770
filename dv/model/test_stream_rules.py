# Tests of the aging admission walk

import pytest

from stream_rule_cases import aging_orders

STREAMS = [("A", 2, [0]), ("B", 5, [1]), ("C", 1, [2]), ("D", 1, [3])]


def admissions(log):
    return [name for kind, name in log if kind == "admitted"]


def test_aged_stream_holds_back_younger():
    first_wave, log = aging_orders(STREAMS, 6, 1, ["A", "B", "D", "C"])
    assert first_wave == ["A", "C"]
    assert log.index(("admitted", "B")) < log.index(("admitted", "D"))
    assert log.index(("done", "A")) < log.index(("admitted", "B"))


def test_aging_off_passes_over():
    first_wave, _ = aging_orders(STREAMS, 6, 0, ["A", "C", "D", "B"])
    assert first_wave == ["A", "C", "D"]


def test_limit_not_reached_passes_over():
    first_wave, _ = aging_orders(STREAMS, 6, 2, ["A", "C", "D", "B"])
    assert first_wave == ["A", "C", "D"]


def test_stream_over_budget_is_exempt():
    streams = [("A", 2, [0]), ("B", 7, [1]), ("C", 1, [2]), ("D", 1, [3])]
    first_wave, log = aging_orders(streams, 6, 1, ["A", "C", "D"])
    assert first_wave == ["A", "C", "D"]
    assert "B" not in admissions(log)


def test_aged_stream_on_held_tile_blocks():
    streams = [("A", 1, [0]), ("B", 1, [0]), ("C", 1, [1]), ("D", 1, [2])]
    first_wave, log = aging_orders(streams, 6, 1, ["A", "C", "B", "D"])
    assert first_wave == ["A", "C"]
    assert admissions(log) == ["A", "C", "B", "D"]


def test_release_of_queued_stream_refused():
    with pytest.raises(ValueError):
        aging_orders(STREAMS, 6, 1, ["B"])
