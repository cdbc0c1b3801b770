# Packet encoding against worked examples

import packets as pk
import network as nw


def test_open_command():
    packet = pk.open_command(5, pk.Rect(0, 0, 3, 3, 15), divisor=4, weight=2, capture_window=96,
                             shift_count=38)
    assert packet.words == [0x0800CFC5, 0x11040002, 0x00600026]


def test_close_command():
    packet = pk.close_command(5, pk.Rect(0, 0, 3, 3, 15))
    assert packet.words == [0x0400CFC5, 0x20000000]


def test_unicast_read():
    packet = pk.unicast_read(2, 1, 0x06, 3, 7)
    assert packet.words == [0x80848187]
    header = packet.header
    assert (header.pkt_class, header.length, header.tx, header.ty, header.stream) == (4, 0, 2, 1, 7)


def test_unicast_write_with_ack():
    packet = pk.unicast_write(0, 3, 0x02, [10, 20], tag=4, ack=True)
    assert packet.words == [0x680E0084, 10, 20]


def test_multicast_write():
    packet = pk.multicast_write(pk.Rect(1, 0, 2, 3, 15), 2, [7, 9])
    assert packet.words == [0x4C408FC0, 2, 7, 9]


def test_fail_entry():
    packet = pk.fail_entry(3, 2, 9, 5, 17, 0x81)
    assert packet.words == [0xC8C80009, 5, 0x00110081]


def test_credit_and_event():
    assert pk.tester_credit(12, 3).words == [0xC402000C, 3]
    assert pk.stream_event(1, pk.EVENT_ADMITTED).words == [0xC0024041]


def test_read_data_response():
    packet = pk.read_data(1, 2, 6, 0x0A, [1, 2])
    assert packet.words == [0xC8484286, 1, 2]


def test_compare_records_span_words():
    first = pk.compare_record(0xA5, 0x3C, 0xFF)
    second = pk.compare_record(0x01, 0x02, 0x03)
    assert first == 0xFF3CA5
    assert pk.pack_records([first, second], 24) == [0x01FF3CA5, 0x00000302]
    assert pk.unpack_records([0x01FF3CA5, 0x00000302], 24)[:2] == [first, second]


def test_load_only_records():
    assert pk.pack_records([0x11, 0x22, 0x33, 0x44, 0x55], 8) == [0x44332211, 0x00000055]


def test_fill_after_last_record():
    words = pk.pack_records([0xFFFFFF], 24, fill=0xAB)
    assert words == [0xABFFFFFF]
    assert pk.unpack_records(words, 24) == [0xFFFFFF]


def test_records_across_packets():
    records = list(range(1, 20))
    packets = [pk.make_packet(pk.CLASS_SCAN, 0, 1, chunk)
               for chunk in pk.split_payload(pk.pack_records(records, 24))]
    assert [len(packet.payload) for packet in packets] == [7, 7, 1]
    payload = [word for packet in packets for word in packet.payload]
    assert pk.unpack_records(payload, 24)[:19] == records


def test_repair_record_and_field():
    record = nw.repair_record(row0=0x123, col1=5)
    assert record == 0x448C280
    words = nw.repair_field_words(nw.repair_field([0, record] + [0] * 14))
    assert words[:3] == [0, 0x48C28000, 0x4]
    assert nw.repair_chain_bits(1 << 40 | 1)[:2] == [1, 0]
