# Checks of the MBIST and redundancy analysis model

import random
from itertools import product

import pytest

import mbist
import redundancy as ra

SMALL = mbist.Geometry(width=8, column_bits=1, rows=6)


def test_geometry_register():
    geometry = mbist.Geometry(width=72, column_bits=3, rows=512)
    assert geometry.register() == 72 | (3 << 8) | (512 << 12)
    assert geometry.words == 4096
    with pytest.raises(ValueError):
        mbist.Geometry(width=8, column_bits=1, rows=4096)


def test_element_and_control_registers():
    item = mbist.element("r0,w1,r1", descending=True, fast_row=True)
    assert item.register() == 1 | 2 | (3 << 2) | (0 << 5) | (3 << 7) | (1 << 9)
    program = mbist.march_c_minus(mbist.CHECKERBOARD)
    assert program.control(0x8001) == 6 | (1 << 5) | (0x8001 << 16)
    assert program.operations == 10


def test_address_orders():
    geometry = mbist.Geometry(width=4, column_bits=1, rows=3)
    up = mbist.addresses(geometry, mbist.element("r0"))
    assert up == [0, 1, 2, 3, 4, 5]
    fast_row = mbist.addresses(geometry, mbist.element("r0", fast_row=True))
    assert fast_row == [0, 2, 4, 1, 3, 5]
    down_fast_row = mbist.addresses(geometry, mbist.element("r0", True, True))
    assert down_fast_row == [5, 3, 1, 4, 2, 0]


def test_backgrounds():
    geometry = mbist.Geometry(width=4, column_bits=1, rows=4)
    assert mbist.background_word(geometry, mbist.SOLID, 1, 1) == 0
    assert mbist.background_word(geometry, mbist.CHECKERBOARD, 0, 0) == 0b1010
    assert mbist.background_word(geometry, mbist.CHECKERBOARD, 1, 0) == 0b0101
    assert mbist.background_word(geometry, mbist.CHECKERBOARD, 1, 1) == 0b1010
    assert mbist.background_word(geometry, mbist.ROW_STRIPE, 1, 0) == 0b1111
    assert mbist.background_word(geometry, mbist.ROW_STRIPE, 2, 1) == 0
    assert mbist.background_word(geometry, mbist.COLUMN_STRIPE, 3, 1) == 0b1010


@pytest.mark.parametrize("background,fast_row", list(product(mbist.BACKGROUNDS, (False, True))))
def test_clean_memory_passes(background, fast_row):
    memory = mbist.Memory(SMALL)
    assert mbist.run_march(memory, mbist.march_c_minus(background, fast_row)) == []


@pytest.mark.parametrize("background", mbist.BACKGROUNDS)
def test_stuck_cell_found_in_every_background(background):
    for value in (0, 1):
        memory = mbist.Memory(SMALL, [mbist.Fault(mbist.CELL, 3, 1, 5, value)])
        fails = mbist.run_march(memory, mbist.march_c_minus(background))
        assert fails
        assert all(fail == (3, 1 << 5) for fail in fails)


def test_row_and_column_faults():
    memory = mbist.Memory(SMALL, [mbist.Fault(mbist.ROW, 2, value=1),
                                  mbist.Fault(mbist.COLUMN, 7, value=0)])
    fails = mbist.run_march(memory, mbist.mats_plus())
    rows = {row for row, _ in fails}
    assert rows == set(range(SMALL.rows))
    assert any(row == 2 and bits == 0xFF for row, bits in fails)
    assert all(bits & 0x80 for row, bits in fails if row != 2)


def test_repairs_hide_faults_and_unused_spares_stay_quiet():
    faults = [mbist.Fault(mbist.ROW, 2, value=1), mbist.Fault(mbist.COLUMN, 4, value=1),
              mbist.Fault(mbist.SPARE_ROW, 1, 0, 1, 1),
              mbist.Fault(mbist.SPARE_COLUMN, 1, 0, 0, 0)]
    record = mbist.make_record([2], [4])
    memory = mbist.Memory(SMALL, faults, record)
    assert mbist.run_march(memory, mbist.march_c_minus()) == []

    # The same faults in spares that are used do fail
    memory = mbist.Memory(SMALL, faults, mbist.make_record([5, 2], [0, 4]))
    fails = mbist.run_march(memory, mbist.march_c_minus())
    assert set(fails) == {(2, 1 << 1), (0, 1 << 4)}


def test_spare_column_fault_follows_its_io():
    faults = [mbist.Fault(mbist.SPARE_COLUMN, 0, 4, 1, 1)]
    memory = mbist.Memory(SMALL, faults, mbist.make_record([], [6]))
    fails = mbist.run_march(memory, mbist.mats_plus())
    assert set(fails) == {(4, 1 << 6)}


def test_must_repair_row_and_column():
    fails = [(1, 0b111), (3, 1 << 6), (4, 1 << 6), (5, 1 << 6), (1, 1 << 7)]
    collection = ra.collect(fails)
    assert collection.must_rows == [1]
    assert collection.must_columns == [6]
    assert collection.entries == [None] * ra.CAM_ENTRIES
    assert not collection.unrepairable
    result = ra.analyse(fails)
    assert not result.unrepairable
    assert result.rows == [1] and result.columns == [6]


def test_must_repair_follows_free_spares():
    # With one free column a row failing in two columns is must-repair
    collection = ra.collect([(4, 0b110)], rows_free=2, columns_free=1)
    assert collection.must_rows == [4]

    # With one free row a column failing in two rows is must-repair
    collection = ra.collect([(4, 0b10), (7, 0b10), (7, 0b1)], rows_free=1, columns_free=2)
    assert collection.must_columns == [1]
    assert collection.entries[0] == (7, [0]) and collection.entries[1] is None

    # A third must-repair row finds no spare
    collection = ra.collect([(1, 0b111), (2, 0b111), (3, 0b111)])
    assert collection.unrepairable and collection.must_rows == [1, 2]


def test_overflow_is_unrepairable():
    fails = [(row, 1 << row) for row in range(9)]
    result = ra.analyse(fails)
    assert result.overflow and result.unrepairable and result.record == 0

    # Fails after an overflow change nothing
    collection = ra.collect(fails + [(0, 0b111)])
    assert collection.overflow and collection.must_rows == []


def test_entry_order_breaks_ties():
    # Two rows with two columns each: two rows beat four columns, in entry order
    result = ra.analyse([(9, 0b11), (3, 0b1100)])
    assert result.rows == [9, 3] and result.columns == []
    assert result.record == mbist.make_record([9, 3], [])

    # One cell: a column and a row cost one spare each, and the empty set wins
    result = ra.analyse([(5, 1 << 4)])
    assert result.rows == [] and result.columns == [4]


def test_no_cover():
    fails = [(0, 0b11), (1, 0b1100), (2, 0b110000), (3, 0b11000000)]
    result = ra.analyse(fails)
    assert not result.overflow and result.unrepairable


def test_fewest_spares():
    result = ra.analyse([(2, 1 << 3), (5, 1 << 3)])
    assert result.rows == [] and result.columns == [3]
    result = ra.analyse([(2, 0b11), (6, 1 << 5)])
    assert result.rows == [2] and result.columns == [5]


def test_taken_spares_move_the_repair_to_a_column():
    # Both spare rows are in use, so one new cell fail needs a column
    result = ra.analyse([(9, 1 << 2)], used_rows=2)
    assert result.rows == [] and result.columns == [2]
    record = result.record
    assert record & 0x7F == 3 and not record >> 26 & 1

    # With every spare taken the memory cannot be repaired
    result = ra.analyse([(9, 1 << 2)], used_rows=2, used_columns=2)
    assert result.unrepairable


def brute_force_repairable(points, rows_free, columns_free):
    rows = sorted({row for row, _ in points})
    columns = sorted({column for _, column in points})
    for row_mask in range(1 << len(rows)):
        chosen_rows = {rows[i] for i in range(len(rows)) if row_mask >> i & 1}
        if len(chosen_rows) > rows_free:
            continue
        for column_mask in range(1 << len(columns)):
            chosen = {columns[i] for i in range(len(columns)) if column_mask >> i & 1}
            if len(chosen) <= columns_free and all(row in chosen_rows or column in chosen
                                                   for row, column in points):
                return True
    return False


def test_repairable_exactly_when_a_cover_exists():
    # Up to eight failing rows cannot overflow the CAM, so the answer must be exact
    rng = random.Random(11)
    for _ in range(1500):
        rows = rng.sample(range(12), rng.randrange(1, 9))
        fails = []
        for _ in range(rng.randrange(1, 9)):
            fails.append((rng.choice(rows), 1 << rng.randrange(10)))
        used_rows = rng.randrange(3)
        used_columns = rng.randrange(3)
        result = ra.analyse(fails, used_rows, used_columns)
        points = {(row, column) for row, bits in fails for column in ra.bit_list(bits)}
        expected = brute_force_repairable(points, 2 - used_rows, 2 - used_columns)
        assert result.unrepairable == (not expected), (fails, used_rows, used_columns)
        if expected:
            assert all(row in result.rows or column in result.columns for row, column in points)
            assert len(result.rows) <= 2 - used_rows
            assert len(result.columns) <= 2 - used_columns


def test_tile_run_signature_and_done():
    tile = mbist.TileMemories()
    tile.configure(0, SMALL)
    tile.configure(3, mbist.Geometry(16, 0, 8), [mbist.Fault(mbist.CELL, 4, 0, 9, 1)])
    tile.configure(5, mbist.Geometry(4, 2, 4), [mbist.Fault(mbist.ROW, 1, value=0),
                                                mbist.Fault(mbist.ROW, 2, value=1),
                                                mbist.Fault(mbist.ROW, 3, value=1)])
    run = ra.run_tile(tile, mbist.march_c_minus(), 0b101001, 0)
    words = run.signature_words()
    assert len(words) == mbist.SIGNATURE_WORDS
    assert words[20] == 0b101001 | (0b101000 << 16)
    assert words[21] == 0b100000
    assert run.done_words() == [3, 0, 2, 1, 0]
    record = (run.repair_field >> 120) & ((1 << 40) - 1)
    assert record == mbist.make_record([], [9])


def test_loaded_repairs_are_not_new():
    tile = mbist.TileMemories()
    tile.configure(2, SMALL, [mbist.Fault(mbist.ROW, 1, value=1), mbist.Fault(mbist.ROW, 4, value=0),
                              mbist.Fault(mbist.CELL, 3, 0, 2, 1)])
    chain = mbist.make_record([1, 4], []) << 80
    run = ra.run_tile(tile, mbist.march_c_minus(), 1 << 2, chain)
    assert run.analyses[2].rows == [] and run.analyses[2].columns == [2]
    assert run.unrepairable == 0
