# LZ repair compression: tokens, one-step lazy parse and decoding

WINDOW = 256
MATCH_MIN = 3
MATCH_MAX = 34
LITERAL_BITS = 9
MATCH_BITS = 14


def longest_match(data, position, window=WINDOW):
    """Longest match at position: (length, distance), smallest distance on a tie.

    The source may overlap the bytes being matched, and the length is capped at
    MATCH_MAX and by the end of the data. Length 0 means no byte matches.
    """
    best_length = 0
    best_distance = 0
    limit = min(MATCH_MAX, len(data) - position)
    for distance in range(1, min(window, position) + 1):
        length = 0
        while length < limit and data[position + length] == data[position + length - distance]:
            length += 1
        if length > best_length:
            best_length = length
            best_distance = distance
    return best_length, best_distance


def parse(data, window=WINDOW):
    """Token list of ('literal', byte) and ('match', length, distance) items.

    At each position the longest match is taken when it has at least MATCH_MIN
    bytes, unless the match starting one byte later is strictly longer. Then the
    byte is sent as a literal and that later match is taken at once, without a
    second look-ahead.
    """
    tokens = []
    position = 0
    while position < len(data):
        length, distance = longest_match(data, position, window)
        if length < MATCH_MIN:
            tokens.append(("literal", data[position]))
            position += 1
            continue
        if position + 1 < len(data):
            next_length, next_distance = longest_match(data, position + 1, window)
            if next_length > length:
                tokens.append(("literal", data[position]))
                tokens.append(("match", next_length, next_distance))
                position += 1 + next_length
                continue
        tokens.append(("match", length, distance))
        position += length
    return tokens


def token_value(token):
    """(value, bit count) of a token, sent least significant bit first."""
    if token[0] == "literal":
        return token[1] << 1, LITERAL_BITS
    _, length, distance = token
    return ((distance - 1) << 6) | ((length - MATCH_MIN) << 1) | 1, MATCH_BITS


def pack_bits(tokens):
    """Token bit stream as (list of 32-bit words, bit count)."""
    words = []
    accumulator = 0
    count = 0
    for token in tokens:
        value, bits = token_value(token)
        accumulator |= value << count
        count += bits
    total = count
    for index in range((total + 31) // 32):
        words.append((accumulator >> (32 * index)) & 0xFFFFFFFF)
    return words, total


def encode(data, window=WINDOW):
    """Compress bytes into (token words, token bit count)."""
    return pack_bits(parse(bytes(data), window))


def decode(words, byte_count, window=WINDOW):
    """Decode byte_count bytes from token words; raises ValueError on a bad stream."""
    stream = 0
    for index, word in enumerate(words):
        stream |= (word & 0xFFFFFFFF) << (32 * index)
    total_bits = 32 * len(words)
    position = 0
    output = bytearray()

    def take(bits):
        nonlocal position
        if position + bits > total_bits:
            raise ValueError("token stream ends inside a token")
        value = (stream >> position) & ((1 << bits) - 1)
        position += bits
        return value

    while len(output) < byte_count:
        if take(1) == 0:
            output.append(take(8))
            continue
        length = take(5) + MATCH_MIN
        distance = take(8) + 1
        if distance > len(output) or distance > window:
            raise ValueError(f"distance {distance} reaches before the stream start")
        if len(output) + length > byte_count:
            raise ValueError("match runs past the session's byte count")
        for _ in range(length):
            output.append(output[-distance])
    return bytes(output), position
