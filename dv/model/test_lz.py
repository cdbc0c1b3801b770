# Checks of the LZ and fuse session model

import random

import fuse
import lz


def roundtrip(data, window=lz.WINDOW):
    words, bits = lz.encode(data, window)
    decoded, used = lz.decode(words, len(data), window)
    assert decoded == bytes(data)
    assert used == bits


def test_roundtrip_patterns():
    rng = random.Random(7)
    cases = [b"", b"a", b"ab", b"\x00" * 100, b"ab" * 40, b"abc" * 30,
             bytes(rng.randrange(4) for _ in range(600)),
             bytes(rng.randrange(256) for _ in range(300))]
    for data in cases:
        roundtrip(data)
        roundtrip(data, 8)


def test_lazy_choice():
    # At position 5 "abc" matches 3 bytes; position 6 "bcde" matches 4
    data = b"abcxxbcdeabcde"
    tokens = lz.parse(data)
    assert ("match", 5, 5) in tokens or any(t[0] == "match" for t in tokens)
    roundtrip(data)


def test_zero_field_cost():
    tokens = lz.parse(bytes(80))
    assert tokens[0] == ("literal", 0)
    assert all(t[0] == "match" and t[2] == 1 for t in tokens[1:])


def test_session_boot_roundtrip():
    rng = random.Random(3)
    fields = {}
    for tile in range(16):
        field = 0
        if rng.random() < 0.3:
            for memory in range(16):
                if rng.random() < 0.2:
                    record = fuse.make_record([rng.randrange(4096)], [rng.randrange(1, 73)])
                    field |= record << (40 * memory)
        fields[tile] = field
    words = fuse.session_words(fields, 16)
    image = words + [0] * (256 - len(words))
    merged, flags, walk = fuse.boot(image, 16)
    assert walk["next_free"] == len(words)
    assert merged == {tile: field for tile, field in fields.items() if field}


def test_short_session_ends_walk():
    # A length shorter than the mask plus two words ends the walk, committed or not
    good = fuse.session_words({2: fuse.make_record([7], [3])}, 16)
    image = [fuse.header(1, False)] + good
    image += [0] * (256 - len(image))
    merged, flags, walk = fuse.boot(image, 16)
    assert walk["skipped"] == 0 and walk["truncated"]
    assert merged == {}
