# Tile scan model against the tile model chapter

import tile


def test_subtract():
    assert tile.add(5, 3, 1, 1) == (2, 1, 0, 0)


def test_add_overflow_and_zero():
    assert tile.add(0x7FFFFFFF, 1, 0, 0) == (0x80000000, 0, 1, 0)
    assert tile.add(0xFFFFFFFF, 1, 0, 0) == (0, 1, 0, 1)


def test_shift_modes():
    assert tile.shift(0x8000000000000000, 4, 5) == 0xF800000000000000
    assert tile.shift(0x8000000000000000, 4, 1) == 0x0800000000000000
    assert tile.shift(0x1, 3, 4) == 0xF
    assert tile.shift(0x1, 3, 0) == 0x8
    assert tile.shift(0x8000000000000001, 1, 2) == 0x3
    assert tile.shift(0xF, 4, 3) == 0xF000000000000000
    assert tile.shift(0xF, 4, 7) == 0xF000000000000000
    assert tile.shift(0x1234, 0, 6) == 0x1234


def test_multiply():
    assert tile.multiply(0xFFFF, 2, 1, 0) == 0xFFFFFFFE
    assert tile.multiply(0xFFFF, 0xFFFF, 0, 0) == 0xFFFE0001
    assert tile.multiply(0x8000, 0x8000, 1, 1) == 0x40000000
    assert tile.multiply(0xFFFF, 0xFFFF, 1, 1) == 1


def test_scan_map():
    vector = 0
    vector = tile.set_field(vector, "add_b", 1 << 6)
    assert (vector >> 38) & 1 == 1
    assert tile.vector_to_chains(vector)[1] == 1
    vector = tile.set_field(0, "mul_product", 1)
    assert tile.vector_to_chains(vector)[7] == 1 << 6


def test_load_then_unload():
    vector = int("1234567890ABCDEF" * 5, 16) & ((1 << tile.SCAN_CELLS) - 1)
    scan = tile.TileScan()
    outs = [scan.shift(value)[1] for value in tile.load_slots(vector)]
    assert outs == [0] * tile.CHAIN_LENGTH
    assert tile.chains_to_vector(scan.chains) == vector
    for slot in range(tile.CHAIN_LENGTH):
        out = scan.shift(0)[1]
        assert out == sum(((vector >> (38 * chain + slot)) & 1) << chain for chain in range(8))


def test_capture_keeps_operands():
    vector = tile.set_field(0, "add_a", 5)
    vector = tile.set_field(vector, "add_b", 3)
    vector = tile.set_field(vector, "add_invert_b", 1)
    vector = tile.set_field(vector, "add_carry_in", 1)
    vector = tile.set_field(vector, "mul_a", 7)
    vector = tile.set_field(vector, "mul_b", 6)
    result = tile.capture_vector(vector)
    assert tile.get_field(result, "add_sum") == 2
    assert tile.get_field(result, "add_carry_out") == 1
    assert tile.get_field(result, "mul_product") == 42
    assert tile.get_field(result, "add_a") == 5
    assert tile.get_field(result, "shift_result") == 0
