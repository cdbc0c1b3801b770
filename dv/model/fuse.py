# Fuse sessions: layout, CRC, boot walk and merge

import zlib

import lz

MARKER = 0xA5
FIELD_BYTES = 80
FIELD_WORDS = 20
RECORD_BITS = 40
MEMS_PER_TILE = 16

BUILDS = {
    "large": {"tiles": 256, "fuse_words": 1024},
    "small": {"tiles": 16, "fuse_words": 256},
}


def mask_words(tiles):
    return (tiles + 31) // 32


def header(length, commit, marker=MARKER, copy=None):
    copy = length if copy is None else copy
    return ((marker << 24) | ((copy & 0x7FF) << 12) | ((length & 0x7FF) << 1)
            | (1 if commit else 0))


def parse_header(word):
    return {"marker": word >> 24, "reserved": (word >> 23) & 1, "copy": (word >> 12) & 0x7FF,
            "length": (word >> 1) & 0x7FF, "commit": word & 1}


def crc(words):
    """CRC-32 (reflected 0xEDB88320, initial and final XOR all ones), bytes of each word low first."""
    data = b"".join((word & 0xFFFFFFFF).to_bytes(4, "little") for word in words)
    return zlib.crc32(data) & 0xFFFFFFFF


def field_bytes(field):
    """The 640-bit repair field (an int) as 80 bytes, bits 7:0 first."""
    return field.to_bytes(FIELD_BYTES, "little")


def session_bytes(fields):
    """Tile mask and byte stream of a session from {tile: field}, zero fields left out."""
    mask = 0
    data = bytearray()
    for tile in sorted(fields):
        if fields[tile]:
            mask |= 1 << tile
            data += field_bytes(fields[tile])
    return mask, bytes(data)


def session_words(fields, tiles, window=lz.WINDOW):
    """The words of one committed session, or [] when every field is zero."""
    mask, data = session_bytes(fields)
    if mask == 0:
        return []
    tokens, _ = lz.encode(data, window)
    mask_list = [(mask >> (32 * index)) & 0xFFFFFFFF for index in range(mask_words(tiles))]
    body = mask_list + tokens
    length = 1 + len(body) + 1
    return [header(length, True)] + body + [crc(body)]


def boot_walk(image, tiles):
    """Walk an image. Returns the committed, CRC-good sessions as (mask, words) and flags."""
    result = {"sessions": [], "bad": 0, "truncated": False, "skipped": 0, "next_free": 0,
              "read_words": 0}
    fuse_words = len(image)
    address = 0
    while address < fuse_words:
        word = image[address]
        if word == 0:
            break
        fields = parse_header(word)
        if (fields["marker"] != MARKER or fields["length"] == 0
                or fields["copy"] != fields["length"]):
            result["truncated"] = True
            break
        length = fields["length"]
        if address + length > fuse_words or length < mask_words(tiles) + 2:
            result["truncated"] = True
            break
        if not fields["commit"]:
            result["skipped"] += 1
            address += length
            continue
        body = image[address + 1:address + length - 1]
        result["read_words"] += length
        if crc(body) != image[address + length - 1]:
            result["bad"] += 1
            address += length
            continue
        count = mask_words(tiles)
        mask = 0
        for index in range(count):
            mask |= body[index] << (32 * index)
        result["sessions"].append((mask, body[count:]))
        address += length
    result["next_free"] = address
    return result


def decode_session(mask, tokens, window=lz.WINDOW):
    """{tile: field} of one session."""
    tiles = [tile for tile in range(mask.bit_length()) if mask >> tile & 1]
    data, _ = lz.decode(tokens, FIELD_BYTES * len(tiles), window)
    return {tile: int.from_bytes(data[FIELD_BYTES * i:FIELD_BYTES * (i + 1)], "little")
            for i, tile in enumerate(tiles)}


def records(field):
    return [(field >> (RECORD_BITS * m)) & ((1 << RECORD_BITS) - 1) for m in range(MEMS_PER_TILE)]


def record_fields(record):
    rows = []
    if record >> 26 & 1:
        rows.append((record >> 14) & 0xFFF)
    if record >> 39 & 1:
        rows.append((record >> 27) & 0xFFF)
    columns = [value for value in (record & 0x7F, (record >> 7) & 0x7F) if value]
    return rows, columns


def make_record(rows, columns):
    record = 0
    if len(rows) > 0:
        record |= (1 << 26) | (rows[0] << 14)
    if len(rows) > 1:
        record |= (1 << 39) | (rows[1] << 27)
    if len(columns) > 0:
        record |= columns[0]
    if len(columns) > 1:
        record |= columns[1] << 7
    return record


def merge_records(old, new):
    """Union of two records, first two of each kind in session order; (record, flagged)."""
    old_rows, old_columns = record_fields(old)
    new_rows, new_columns = record_fields(new)
    rows = list(old_rows)
    for row in new_rows:
        if row not in rows:
            rows.append(row)
    columns = list(old_columns)
    for column in new_columns:
        if column not in columns:
            columns.append(column)
    flagged = len(rows) > 2 or len(columns) > 2
    return make_record(rows[:2], columns[:2]), flagged


def boot(image, tiles):
    """Merged repair fields {tile: field}, flagged memories {tile: mask} and the walk result."""
    walk = boot_walk(image, tiles)
    merged = {}
    flags = {}
    for mask, tokens in walk["sessions"]:
        for tile, field in decode_session(mask, tokens).items():
            old = merged.get(tile, 0)
            new_field = 0
            for memory, (old_record, new_record) in enumerate(zip(records(old), records(field))):
                record, flagged = merge_records(old_record, new_record)
                new_field |= record << (RECORD_BITS * memory)
                if flagged:
                    flags[tile] = flags.get(tile, 0) | (1 << memory)
            merged[tile] = new_field
    return merged, flags, walk
