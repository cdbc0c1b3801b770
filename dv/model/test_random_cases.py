# Random mixed-traffic case generator

import collections

import pytest

import casefile as cf
import network as nw
import packets as pk
import random_cases as rnd

CASE_LIMIT_BYTES = 200_000


class Generated:
    def __init__(self, seed):
        self.case = rnd.random_mix_case(nw.SMALL, seed)
        self.stats = self.case.stats
        # The writer adds the end step on every call, so the text is taken once
        self.text = self.case.text()
        self.words = [int(line, 16) for line in self.text.splitlines() if not line.startswith("//")]


@pytest.fixture(scope="module")
def cases():
    return {seed: Generated(seed) for seed in rnd.SEEDS}


def steps(words):
    assert words[0] == cf.MAGIC
    position = 1
    while position < len(words):
        op, count = words[position] >> 24, words[position] & 0xFFFFFF
        yield op, words[position + 1:position + 1 + count]
        position += 1 + count


def test_same_seed_same_case(cases):
    assert Generated(3).text == cases[3].text
    assert cases[3].text != cases[4].text


def test_cases_are_well_formed_and_small(cases):
    for case in cases.values():
        assert len(case.text) < CASE_LIMIT_BYTES
        ops = [op for op, _ in steps(case.words)]
        assert ops[-1] == cf.OP_END and ops.count(cf.OP_END) == 1


def test_groups_keep_open_order_on_every_tile():
    for seed in range(200):
        case = rnd.MixScenario("groups", nw.SMALL, seed)
        mbist_rect, first, second = rnd.choose_groups(case, seed % 2 == 0)
        members = lambda rect: set(case.chip.members(rect))
        first_sets = [members(rect) for rect in first]
        mbist_set = members(mbist_rect) if mbist_rect else set()
        assert first_sets and all(first_sets)
        for position, group in enumerate(first_sets):
            assert not group & mbist_set
            for other in first_sets[position + 1:]:
                assert not group & other
        first_union = set().union(*first_sets)
        second_sets = [members(rect) for rect in second]
        for position, group in enumerate(second_sets):
            # Queued behind a group it overlaps, never beside another overlapping group
            assert group & first_union and not group & mbist_set
            for other in second_sets[position + 1:]:
                assert not group & other


def test_budget_round_pauses_the_youngest():
    case = rnd.MixScenario("budget", nw.SMALL, 11)
    case.boot_fields({})
    case.finish_boot()
    rnd.budget_round(case)
    assert case.stats["paused"] >= 1
    writes = [args for op, args in steps(case.out.words) if op == cf.OP_APB_WRITE]
    assert any(args[0] == 0x10 and args[1] < rnd.FULL_BUDGET for args in writes)


def test_mix_covers_every_kind_of_traffic(cases):
    total = collections.Counter()
    for case in cases.values():
        total.update(case.stats)
    wanted = ["fail_entries", "overflows", "paused", "mbist", "overlapping", "backpressure",
              "egress_open", "multicast_write", "acknowledged_write", "unacknowledged_write",
              "read", "no_stream", "load_only", "compare_records", "compare_off", "window",
              "no_window"]
    wanted += [f"bad_{kind}" for kind in rnd.BAD_KINDS]
    wanted += [f"side_{choice}" for choice in range(6)]
    wanted += [f"divisor_{divisor}" for divisor in (2, 16)]
    missing = [name for name in wanted if total[name] == 0]
    assert missing == []


def test_expectations_come_before_their_stimulus(cases):
    for case in cases.values():
        expected_streams = set()
        for op, args in steps(case.words):
            if op == cf.OP_EXP_EGRESS:
                packet = pk.Packet(list(args[1:]))
                if packet.header.pkt_class == pk.CLASS_RESPONSE and \
                        packet.header.subtype == pk.RESP_EVENT and \
                        packet.header.aux == pk.EVENT_ADMITTED:
                    expected_streams.add(packet.header.stream)
            elif op == cf.OP_PACKET and args[0] & cf.PKT_OPEN:
                stream = pk.Header.decode(args[1]).stream
                assert stream in expected_streams
                expected_streams.discard(stream)
