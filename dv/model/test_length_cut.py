# Walk of a session whose length pulse was cut

import fuse
import length_cut_cases as lc

TILES = 16
FUSE_WORDS = 256


def image_with_cut(first, second, bit, value):
    header = lc.cut_header(len(second), bit, value)
    words = first + [header] + second[1:]
    return words + [0] * (FUSE_WORDS - len(words))


def sessions():
    first = fuse.session_words({0: 0x1234 << 40}, TILES)
    second = fuse.session_words({1: 0xBEEF, 5: 0x77 << 200}, TILES)
    return first, second


def test_pulsed_bits_are_length_then_copy():
    assert lc.pulsed_bits(21) == [1, 3, 5, 12, 14, 16]
    assert lc.cut_header(21, 14, 0) == 0xA500102A
    assert lc.cut_header(21, 16, 1) == fuse.header(21, False)


def test_every_cut_but_the_last_copy_bit_at_one_ends_the_walk():
    first, second = sessions()
    bits = lc.pulsed_bits(len(second))
    for value in (0, 1):
        for bit in bits:
            walk = fuse.boot_walk(image_with_cut(first, second, bit, value), TILES)
            assert len(walk["sessions"]) == 1
            if value == 1 and bit == bits[-1]:
                assert not walk["truncated"] and walk["skipped"] == 1
                assert walk["next_free"] == len(first) + len(second)
            else:
                assert walk["truncated"] and walk["next_free"] == len(first)
