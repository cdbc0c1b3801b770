#!/usr/bin/env python3
"""Write the encoder and programmer case files from the LZ and fuse reference models."""

import argparse
import pathlib
import random
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))

import fuse  # noqa: E402
import lz  # noqa: E402

CASES = ROOT / "dv" / "tests" / "cases"
GENERATOR = "dv/lzprog/gen_lz_cases.py"


def lazy_count(data, window):
    """Number of positions where the later match wins, by the reference parse rule."""
    count = 0
    position = 0
    while position < len(data):
        length, _ = lz.longest_match(data, position, window)
        if length < lz.MATCH_MIN:
            position += 1
            continue
        if position + 1 < len(data):
            later, _ = lz.longest_match(data, position + 1, window)
            if later > length:
                count += 1
                position += 1 + later
                continue
        position += length
    return count


def repair_field(rng, repaired):
    """A 640-bit repair field with the given number of repaired memories."""
    field = 0
    for memory in rng.sample(range(fuse.MEMS_PER_TILE), repaired):
        rows = rng.sample(range(4096), rng.choice([0, 1, 1, 2]))
        columns = rng.sample(range(1, 128), rng.choice([0, 0, 1, 2]))
        if not rows and not columns:
            rows = [rng.randrange(4096)]
        record = fuse.make_record(rows, columns)
        field |= record << (fuse.RECORD_BITS * memory)
    return field


def repair_fields(rng, tiles, fraction):
    """{tile: field} with about fraction of the tiles' memories repaired."""
    fields = {}
    for tile in range(tiles):
        count = sum(1 for _ in range(fuse.MEMS_PER_TILE) if rng.random() < fraction)
        if count:
            fields[tile] = repair_field(rng, count)
    return fields


def repaired_memories(rng, tiles, count, taken):
    """{tile: field} with exactly count memories repaired, none of them in taken."""
    memories = [m for m in range(tiles * fuse.MEMS_PER_TILE) if m not in taken]
    chosen = rng.sample(memories, count)
    taken.update(chosen)
    fields = {}
    for memory in chosen:
        tile, slot = divmod(memory, fuse.MEMS_PER_TILE)
        rows = rng.sample(range(4096), rng.choice([0, 1, 1, 2]))
        columns = rng.sample(range(1, 128), rng.choice([0, 0, 1, 2]))
        if not rows and not columns:
            rows = [rng.randrange(4096)]
        record = fuse.make_record(rows, columns)
        fields[tile] = fields.get(tile, 0) | (record << (fuse.RECORD_BITS * slot))
    return fields


def lazy_streams(rng, window, wanted):
    """Short streams over small alphabets in which the lazy rule fires."""
    streams = []
    while len(streams) < wanted:
        alphabet = rng.randrange(2, 5)
        data = bytes(rng.randrange(alphabet) + 0x61 for _ in range(rng.randrange(12, 60)))
        if lazy_count(data, window):
            streams.append(data)
    return streams


def encoder_streams(rng, window):
    streams = []
    streams.append(("single byte", b"\x5a"))
    streams.append(("two bytes", b"\x01\x02"))
    streams.append(("random", bytes(rng.randrange(256) for _ in range(400))))
    streams.append(("random small alphabet", bytes(rng.randrange(3) for _ in range(700))))
    streams.append(("long run", b"\x00" * 300))
    streams.append(("period 2", b"\x12\x34" * 90))
    streams.append(("period 3", b"\x01\x02\x03" * 70))
    span = min(window, 256)
    head = bytes(rng.randrange(256) for _ in range(span))
    streams.append(("distance at the window", head + head[:40] + b"\x77" + head[:5]))
    streams.append(("beyond the window", head + b"\xee" + head[:20]))
    for run in (33, 34, 35, 36, 37, 68, 69, 70):
        streams.append((f"run of {run}", b"\x09" + b"\x55" * run + b"\x0a"))
    streams.append(("runs ending at the stream end", b"\x44" * 35))
    streams.append(("three bytes", b"\x07\x07\x07"))
    streams.append(("four equal", b"\x07\x07\x07\x07"))
    streams.append(("lazy example", b"abcxxbcdeabcde"))
    for data in lazy_streams(rng, window, 40):
        streams.append(("lazy", data))
    for fraction in (0.03, 0.02, 0.01, 0.2):
        fields = repair_fields(rng, 24, fraction)
        _, data = fuse.session_bytes(fields)
        if data:
            streams.append((f"repair fields {fraction}", data))
    for _ in range(20):
        kind = rng.randrange(3)
        if kind == 0:
            data = bytes(rng.choice([0, 0, 0, rng.randrange(256)]) for _ in range(rng.randrange(1, 300)))
        elif kind == 1:
            base = bytes(rng.randrange(256) for _ in range(rng.randrange(1, 6)))
            data = (base * 200)[:rng.randrange(1, 400)]
        else:
            data = bytes(rng.randrange(2) for _ in range(rng.randrange(1, 200)))
        streams.append(("mixed", data))
    return streams


def token_word(token):
    value, bits = lz.token_value(token)
    return (bits << 16) | value


def write_encoder_cases(path, window, seed):
    rng = random.Random(seed)
    streams = encoder_streams(rng, window)
    lines = [f"// Encoder cases, window {window}, written by {GENERATOR} from the LZ reference model",
             "// sessions; per session: byte count, bytes, token count, tokens as bits << 16 | value"]
    words = [len(streams)]
    total_lazy = 0
    for _, data in streams:
        tokens = lz.parse(data, window)
        total_lazy += lazy_count(data, window)
        words.append(len(data))
        words += list(data)
        words.append(len(tokens))
        words += [token_word(token) for token in tokens]
    lines += [f"{word:08x}" for word in words]
    path.write_text("\n".join(lines) + "\n")
    print(f"{path.relative_to(ROOT)}: {len(streams)} streams, {sum(len(d) for _, d in streams)} bytes, "
          f"{total_lazy} lazy choices")


def cut_session(rng, tiles):
    """Fields of a small session whose length has at least three bits set."""
    while True:
        fields = {tile: repair_field(rng, rng.randrange(1, 4))
                  for tile in rng.sample(range(tiles), rng.randrange(1, 3))}
        if bin(len(fuse.session_words(fields, tiles))).count("1") >= 3:
            return fields


def length_cuts(before, words, tiles):
    """A core reset in the pulse of each length bit, the cut bit read back as 0 and as 1.

    The header then holds the marker, the length bits pulsed before the cut and the cut
    bit. Per cut: bit, value, header word, and the walk of the reference model over the
    image (truncated, uncommitted sessions skipped, next free word)."""
    fuse_words = fuse.BUILDS["large" if tiles > 16 else "small"]["fuse_words"]
    length = fuse.parse_header(words[0])["length"]
    pulsed = fuse.header(length, False) & ~fuse.header(0, False)
    cuts = []
    for bit in range(32):
        if not pulsed >> bit & 1:
            continue
        for value in (0, 1):
            header = fuse.header(0, False) | (pulsed & ((1 << bit) - 1)) | (value << bit)
            image = before + [header] + words[1:]
            walk = fuse.boot_walk(image + [0] * (fuse_words - len(image)), tiles)
            cuts.append([bit, value, header, int(walk["truncated"]), walk["skipped"],
                         walk["next_free"]])
    return cuts


def write_session_cases(path, build, seed):
    """Programmer sessions: fields per tile, then the expected session words.

    The last session is the one cut by a core reset in a length pulse, and its cuts
    follow the sessions."""
    rng = random.Random(seed)
    tiles = fuse.BUILDS[build]["tiles"]
    sessions = []
    sessions.append(repair_fields(rng, tiles, 0.03 if build == "small" else 0.004))
    sessions.append(repair_fields(rng, tiles, 0.02 if build == "small" else 0.003))
    sessions.append({})
    sessions.append({rng.randrange(tiles): repair_field(rng, 2)})
    memories = tiles * fuse.MEMS_PER_TILE
    taken = set()
    sessions.append(repaired_memories(rng, tiles, round(memories * 0.03), taken))
    taken = set()
    sessions.append(repaired_memories(rng, tiles, round(memories * 0.02), taken))
    sessions.append(repaired_memories(rng, tiles, round(memories * 0.01), taken))
    sessions.append(cut_session(rng, tiles))
    lines = [f"// Programmer sessions, {build} build, written by {GENERATOR} from the fuse reference model",
             "// sessions; per session: tile count, per tile (index, 20 field words), "
             "session word count, session words; cut count, per cut (bit, value, header, "
             "truncated, skipped, next free) after session 0 and in the last session"]
    words = [len(sessions)]
    for fields in sessions:
        words.append(len(fields))
        for tile in sorted(fields):
            words.append(tile)
            words += [(fields[tile] >> (32 * index)) & 0xFFFFFFFF for index in range(fuse.FIELD_WORDS)]
        expected = fuse.session_words(fields, tiles)
        words.append(len(expected))
        words += expected
    cuts = length_cuts(fuse.session_words(sessions[0], tiles), fuse.session_words(sessions[-1], tiles),
                       tiles)
    words.append(len(cuts))
    for cut in cuts:
        words += cut
    lines += [f"{word:08x}" for word in words]
    path.write_text("\n".join(lines) + "\n")
    print(f"{path.relative_to(ROOT)}: {len(sessions)} sessions, "
          f"{[len(fuse.session_words(s, tiles)) for s in sessions]} words, "
          f"{[len(s) for s in sessions]} tiles, {len(cuts)} length cuts "
          f"({sum(1 for cut in cuts if not cut[3])} walked past)")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=11)
    args = parser.parse_args()
    CASES.mkdir(parents=True, exist_ok=True)
    write_encoder_cases(CASES / "lz_encoder.hex", lz.WINDOW, args.seed)
    write_encoder_cases(CASES / "lz_encoder_w8.hex", 8, args.seed + 1)
    write_session_cases(CASES / "fuse_sessions_large.hex", "large", args.seed + 2)
    write_session_cases(CASES / "fuse_sessions_small.hex", "small", args.seed + 3)


if __name__ == "__main__":
    main()
