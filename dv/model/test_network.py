# Membership, admission and stream expectations

import network as nw
import packets as pk
from tile import TileScan


def small_chip(types=None):
    types = types or [index % 4 for index in range(16)]
    return nw.Chip(nw.SMALL, types, lambda index, tile_type: TileScan())


def test_rectangle_and_type():
    chip = small_chip()
    assert chip.members(pk.Rect(0, 0, 1, 1, 15)) == [0, 1, 4, 5]
    assert chip.members(pk.Rect(0, 0, 3, 3, 1)) == [1, 5, 9, 13]
    assert chip.members(pk.Rect(1, 2, 2, 3, 2)) == [10, 14]
    assert chip.members(pk.Rect(3, 3, 3, 3, 0)) == []


def test_rect_validity():
    chip = small_chip()
    assert chip.rect_valid(pk.Rect(0, 0, 3, 3))
    assert not chip.rect_valid(pk.Rect(0, 0, 4, 3))
    assert not chip.rect_valid(pk.Rect(2, 0, 1, 3))


def test_weight_skips_harvested():
    chip = small_chip()
    spec = nw.StreamSpec(1, pk.Rect(0, 0, 1, 1, 15), [], 4, weight=3)
    assert chip.stream_weight(spec) == 12
    chip.write_register(5, nw.NODE_CONTROL, 1)
    assert chip.stream_weight(spec) == 9


def test_admission_disjoint_and_overlap():
    chip = small_chip()
    first = nw.StreamSpec(1, pk.Rect(0, 0, 1, 3), [], 4)
    second = nw.StreamSpec(2, pk.Rect(2, 0, 3, 3), [], 4)
    third = nw.StreamSpec(3, pk.Rect(1, 1, 2, 2), [], 4)
    assert nw.Admission(chip, 100).plan([first, second, third]) == {1: [], 2: [], 3: [1, 2]}


def test_admission_budget():
    chip = small_chip()
    first = nw.StreamSpec(1, pk.Rect(0, 0, 1, 3), [], 4, weight=2)
    second = nw.StreamSpec(2, pk.Rect(2, 0, 3, 3), [], 4, weight=2)
    plan = nw.Admission(chip, 20).plan([first, second])
    assert plan[1] == [] and plan[2] == []
    plan = nw.Admission(chip, 16).plan([first, second])
    assert plan[1] == [] and 2 in plan


def test_fail_entries_and_limit():
    chip = small_chip()
    records = [pk.compare_record(0, 0x00, 0xFF)] * 3 + [pk.compare_record(0, 0x05, 0x0F)] * 3
    spec = nw.StreamSpec(1, pk.Rect(0, 0, 0, 0), records, shift_count=3)
    result = chip.run_stream(0, spec, fail_limit=2)
    assert result.fails == [(1, 0, 0x05), (1, 1, 0x05)]
    assert (result.failing_slots, result.overflows, result.patterns) == (3, 1, 2)


def test_compare_disabled_logs_nothing():
    chip = small_chip()
    records = [pk.compare_record(0, 0xFF, 0xFF)] * 4
    spec = nw.StreamSpec(1, pk.Rect(0, 0, 0, 0), records, shift_count=2, compare=0)
    assert chip.run_stream(0, spec, fail_limit=8).fails == []
