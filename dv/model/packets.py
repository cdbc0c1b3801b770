# Packet formats

from dataclasses import dataclass, field

CLASS_STREAM = 0
CLASS_SCAN = 1
CLASS_MC_WRITE = 2
CLASS_UC_WRITE = 3
CLASS_UC_READ = 4
CLASS_REPAIR = 5
CLASS_RESPONSE = 6
CLASS_SPARE = 7

RESP_FAIL = 0
RESP_READ_DATA = 1
RESP_WRITE_ACK = 2
RESP_DONE = 3
RESP_REPAIR_LOADED = 4
RESP_PAUSED = 5
RESP_CREDIT = 8
RESP_EVENT = 9

EVENT_ADMITTED = 1
EVENT_PAUSED = 2
EVENT_RESUMED = 3
EVENT_DONE = 4
EVENT_ERROR = 5
EVENT_REJECTED = 6

CMD_OPEN = 1
CMD_CLOSE = 2

MODE_SCAN = 0
MODE_MBIST = 1

FORMAT_COMPARE = 0
FORMAT_LOAD_ONLY = 1

TYPE_ANY = 15
MAX_PAYLOAD = 7
FIRST_INTERNAL_TAG = 32


def bits(value, high, low):
    return (value >> low) & ((1 << (high - low + 1)) - 1)


def place(value, high, low):
    width = high - low + 1
    if value < 0 or value >= (1 << width):
        raise ValueError(f"{value} does not fit in bits {high}:{low}")
    return value << low


@dataclass(frozen=True)
class Rect:
    tx0: int
    ty0: int
    tx1: int
    ty1: int
    tile_type: int = TYPE_ANY

    def addressing(self):
        return (place(self.tx0, 19, 16) | place(self.ty0, 15, 12) | place(self.tx1, 11, 8)
                | place(self.ty1, 7, 4) | place(self.tile_type, 3, 0))

    @staticmethod
    def from_addressing(addressing):
        return Rect(bits(addressing, 19, 16), bits(addressing, 15, 12), bits(addressing, 11, 8),
                    bits(addressing, 7, 4), bits(addressing, 3, 0))

    def contains(self, tx, ty, tile_type):
        inside = self.tx0 <= tx <= self.tx1 and self.ty0 <= ty <= self.ty1
        return inside and (self.tile_type == TYPE_ANY or self.tile_type == tile_type)


def unicast_addressing(tx, ty, class_field):
    return place(tx, 19, 16) | place(ty, 15, 12) | place(class_field, 11, 0)


def header(pkt_class, length, addressing, stream):
    return (place(pkt_class, 31, 29) | place(length, 28, 26) | place(addressing, 25, 6)
            | place(stream, 5, 0))


@dataclass
class Header:
    pkt_class: int
    length: int
    addressing: int
    stream: int

    @staticmethod
    def decode(word):
        return Header(bits(word, 31, 29), bits(word, 28, 26), bits(word, 25, 6), bits(word, 5, 0))

    @property
    def tx(self):
        return bits(self.addressing, 19, 16)

    @property
    def ty(self):
        return bits(self.addressing, 15, 12)

    @property
    def class_field(self):
        return bits(self.addressing, 11, 0)

    @property
    def rect(self):
        return Rect.from_addressing(self.addressing)

    @property
    def subtype(self):
        return bits(self.addressing, 11, 8)

    @property
    def aux(self):
        return bits(self.addressing, 7, 0)


@dataclass
class Packet:
    words: list = field(default_factory=list)

    @property
    def header(self):
        return Header.decode(self.words[0])

    @property
    def payload(self):
        return self.words[1:]


def make_packet(pkt_class, addressing, stream, payload=()):
    payload = list(payload)
    if len(payload) > MAX_PAYLOAD:
        raise ValueError("payload longer than seven words")
    return Packet([header(pkt_class, len(payload), addressing, stream)] + payload)


# Stream commands

def stream_word0(kind, mode=MODE_SCAN, fmt=FORMAT_COMPARE, compare=1, divisor=4, weight=1):
    return (place(kind, 31, 28) | place(mode, 27, 26) | place(fmt, 25, 25) | place(compare, 24, 24)
            | place(divisor, 20, 16) | place(weight, 7, 0))


def stream_word1(capture_window, shift_count):
    return place(capture_window, 31, 16) | place(shift_count, 15, 0)


def open_command(stream, rect, mode=MODE_SCAN, fmt=FORMAT_COMPARE, compare=1, divisor=4,
                 weight=1, capture_window=64, shift_count=16):
    payload = [stream_word0(CMD_OPEN, mode, fmt, compare, divisor, weight),
               stream_word1(capture_window, shift_count)]
    return make_packet(CLASS_STREAM, rect.addressing(), stream, payload)


def close_command(stream, rect):
    return make_packet(CLASS_STREAM, rect.addressing(), stream, [stream_word0(CMD_CLOSE, 0, 0, 0, 0, 0)])


# Register accesses

def reg_field(addr, count=0, ack=0):
    return place(ack, 11, 11) | place(count, 10, 8) | place(addr, 7, 0)


def unicast_write(tx, ty, addr, data, tag=0, ack=False):
    return make_packet(CLASS_UC_WRITE, unicast_addressing(tx, ty, reg_field(addr, 0, int(ack))), tag,
                       data)


def unicast_read(tx, ty, addr, count, tag):
    return make_packet(CLASS_UC_READ, unicast_addressing(tx, ty, reg_field(addr, count - 1)), tag)


def multicast_write(rect, addr, data):
    if not data:
        raise ValueError("a multicast write carries at least one data word")
    return make_packet(CLASS_MC_WRITE, rect.addressing(), 0, [place(addr, 7, 0)] + list(data))


# Responses

def response_field(subtype, aux=0):
    return place(subtype, 11, 8) | place(aux, 7, 0)


def response(tx, ty, subtype, stream, aux=0, payload=()):
    return make_packet(CLASS_RESPONSE, unicast_addressing(tx, ty, response_field(subtype, aux)),
                       stream, payload)


def fail_entry(tx, ty, stream, pattern, shift_cycle, channels):
    return response(tx, ty, RESP_FAIL, stream, 0,
                    [pattern, place(shift_cycle, 31, 16) | place(channels, 7, 0)])


def read_data(tx, ty, tag, addr, words):
    return response(tx, ty, RESP_READ_DATA, tag, addr, words)


def write_ack(tx, ty, tag, addr):
    return response(tx, ty, RESP_WRITE_ACK, tag, addr)


def tester_credit(stream, credits):
    return response(0, 0, RESP_CREDIT, stream, 0, [credits])


def stream_event(stream, event):
    return response(0, 0, RESP_EVENT, stream, event)


# Records

def compare_record(scan_in, expected, mask):
    return place(scan_in, 7, 0) | place(expected, 15, 8) | place(mask, 23, 16)


def pack_records(records, record_bits, fill=0):
    # Pack least significant bit first without gaps; fill holds the bits after the last record.
    stream = 0
    for index, record in enumerate(records):
        stream |= (record & ((1 << record_bits) - 1)) << (index * record_bits)
    total = len(records) * record_bits
    words = (total + 31) // 32
    spare = words * 32 - total
    if spare:
        stream |= (fill & ((1 << spare) - 1)) << total
    return [(stream >> (32 * index)) & 0xFFFFFFFF for index in range(words)]


def unpack_records(words, record_bits):
    stream = 0
    for index, word in enumerate(words):
        stream |= (word & 0xFFFFFFFF) << (32 * index)
    count = len(words) * 32 // record_bits
    return [(stream >> (index * record_bits)) & ((1 << record_bits) - 1) for index in range(count)]


def split_payload(words, sizes=None):
    # Cut a stream's payload into data packets of up to seven words.
    chunks = []
    position = 0
    index = 0
    while position < len(words):
        size = MAX_PAYLOAD if sizes is None else sizes[index % len(sizes)]
        chunks.append(words[position:position + size])
        position += size
        index += 1
    return chunks
