"""Reference model on known packets"""

import os
import random
import subprocess
import sys
from pathlib import Path

import pytest
from scapy.contrib.geneve import GENEVE
from scapy.layers.inet import IP, TCP, UDP
from scapy.layers.inet6 import IPv6
from scapy.layers.l2 import Dot1AD, Dot1Q, Ether
from scapy.layers.vxlan import VXLAN

from dv.model.image import ImageBuilder, key_bits, vliw_row
from dv.model.mns_model import BlockModel, EgressScheduler, Outcome, RecordDecoder, h3_hash, parse_image
from dv.model.mns_model import constants as c
from dv.model.mns_model import records
from dv.model.mns_model.admission import ADMIT_FULL, ADMIT_OK, ADMIT_QUOTA, BufferModel, Counts
from dv.model.mns_model import layouts as lay
from dv.model.mns_model.config import StageTables
from dv.model.mns_model.stage import alu_target, bucket_numbers, h3_hash_bits, slot_keys, ternary_entries, vliw_program
from dv.model.programs import (
    ENCAP_OUTER_MAC,
    ENCAP_SOURCE_IP,
    Acl,
    Ipv4Router,
    L2Forward,
    PassThrough,
    StatefulChain,
    VxlanDecap,
    VxlanEncap,
    COMMAND_NONE,
    COUNT,
    COUNT_BYTES_ONLY,
    COUNT_READ,
    COUNT_RETURN_OLD,
    TRACK_MIN_MAX,
    TRACK_READ,
    TRACK_RETURN_ORDER,
    TRACK_SATURATE,
    TRACK_SATURATE_ONLY,
    TRACK_WRITE_ONLY,
    FlowCounter,
    Tracker,
    build_image,
    parse_graph,
    state_row,
    transition_row,
    write_parse_graph,
)
from dv.model.traffic import ip_text, mac_text, pad, stats_fields, stats_frame, tenant_image

TENANT_IMAGE = Path(__file__).resolve().parents[1] / "tests" / "cases" / "tenants.img"
SMALL_TENANT_IMAGE = TENANT_IMAGE.with_name("tenants_small.img")


def model_with(builder: ImageBuilder, **options) -> BlockModel:
    model = BlockModel(**options)
    model.apply_records(builder.records)
    assert not model.mgmt_errors
    return model


def tagged(vlan: int, *layers, dst="02:00:00:00:00:01"):
    packet = Ether(dst=dst, src="02:00:00:00:00:02") / Dot1Q(vlan=vlan)
    for layer in layers:
        packet = packet / layer
    return packet


def checksums_hold(frame: bytes) -> bool:
    """Every IPv4, TCP and non-zero UDP checksum of the frame is what scapy computes."""
    packet = Ether(frame)
    rebuilt = Ether(frame)
    layers = []
    for kind in (IP, TCP, UDP):
        for position in range(1, 4):
            layer = rebuilt.getlayer(kind, position)
            if layer is None or (kind is UDP and layer.chksum == 0):
                continue
            layers.append((kind, position))
            del layer.chksum
    rebuilt = Ether(bytes(rebuilt))
    return all(packet.getlayer(k, p).chksum == rebuilt.getlayer(k, p).chksum for k, p in layers)


# Image and records
def test_image_round_trip(tmp_path):
    builder = ImageBuilder()
    builder.module_enable(3)
    builder.segment(2, 5, 1, exact_base=64, exact_count=16, default_action=3)
    builder.commit(5)
    builder.sync()
    path = builder.save(tmp_path / "round_trip.img", "round trip")
    words = parse_image(path.read_text())
    assert words == builder.words()
    # The example of doc/interface.rst "Configuration image"
    assert parse_image("# enable module 3\nS 1040018000000001\nD 0000000000000001 L\n") == words[:2]
    model = BlockModel()
    model.load_image(path)
    assert model.config.module_enable[3] == 1
    assert model.config.active_bank[5] == 1
    assert model.config.sync_count == 1
    print(f"{len(words)} words read back from {path.name}")


def test_tenant_image_is_current():
    """The committed image is what the builder writes, regenerate it with python -m dv.model.traffic."""
    assert TENANT_IMAGE.read_text() == tenant_image()


@pytest.mark.parametrize(
    "words, cause",
    [
        ([(records.encode_header(6, 0, 0, 0, 0, 0, 0), True, True)], records.CAUSE_OPCODE),
        ([(records.encode_header(1, 4, 0, 0, 0, 0, 1) | 1 << 33, True, False), (1, False, True)], records.CAUSE_ZERO_FIELD),
        ([(records.encode_header(1, 4, 0, 33, 0, 0, 1), True, False), (1, False, True)], records.CAUSE_MODULE),
        ([(records.encode_header(1, 0x09, 0, 0, 0, 0, 1), True, False), (1, False, True)], records.CAUSE_RESOURCE),
        ([(records.encode_header(2, 0, 0, 1, 0, 0, 1), True, False), (1, False, True)], records.CAUSE_LENGTH),
        ([(records.encode_header(1, 4, 0, 1, 0, 1, 1), True, False), (1, False, True)], records.CAUSE_INDEX),
        ([(records.encode_header(1, 4, 0, 1, 0, 0, 2), True, False), (1, False, True)], records.CAUSE_EARLY_LAST),
        ([(records.encode_header(1, 4, 0, 1, 0, 0, 1), True, False), (1, False, False)], records.CAUSE_MISSING_LAST),
        (
            [(records.encode_header(1, 4, 0, 1, 0, 0, 2), True, False), (records.encode_header(5, 0, 0, 0, 0, 0, 0), True, True)],
            records.CAUSE_START_INSIDE,
        ),
        ([(records.encode_header(5, 0, 0, 0, 0, 0, 0), True, True), (7, False, True)], records.CAUSE_NO_START),
    ],
)
def test_malformed_records(words, cause):
    decoder = RecordDecoder()
    decoder.discarding = False
    for word in words:
        decoder.push(*word)
    assert [error.cause for error in decoder.errors][0] == cause


def test_leftover_words_after_reset_are_discarded():
    decoder = RecordDecoder()
    header = records.encode_header(1, 4, 0, 1, 0, 0, 1)
    assert decoder.push(header, False, False) is None
    assert decoder.push(1, False, True) is None
    assert not decoder.errors
    record = decoder.push(header, True, False) or decoder.push(1, False, True)
    assert record.module == 1 and record.data == [1]


# Exact match hashing, doc/stage.rst "Exact match"
def test_h3_is_linear_and_buckets_stay_in_partition():
    generator = random.Random(1)
    for _ in range(200):
        a, b = generator.getrandbits(c.LOOKUP_KEY_BITS), generator.getrandbits(c.LOOKUP_KEY_BITS)
        for way in range(2):
            assert h3_hash(way, a ^ b) == h3_hash(way, a) ^ h3_hash(way, b)
            assert 0 <= h3_hash(way, a) < 1024
        assert all(96 <= bucket < 112 for bucket in bucket_numbers(a, 96, 16))
    assert h3_hash(0, 1) != h3_hash(1, 1)


# Precomputed tables and decoded rows against the rows themselves
def test_h3_byte_tables_equal_the_bit_matrix():
    generator = random.Random(2)
    keys = [0, 1, 1 << (c.LOOKUP_KEY_BITS - 1), (1 << c.LOOKUP_KEY_BITS) - 1]
    keys += [generator.getrandbits(c.LOOKUP_KEY_BITS) for _ in range(500)]
    for key in keys:
        for way in range(2):
            assert h3_hash(way, key) == h3_hash_bits(way, key)


def test_decoded_rows_equal_their_fields():
    generator = random.Random(3)
    for _ in range(200):
        row = generator.getrandbits(lay.VLIW_ROW_BITS)
        alus, stateful = vliw_program(row)
        expected = []
        for number in range(lay.N_ALUS):
            instruction = lay.alu_instruction(row, number)
            if 1 <= instruction["op"] <= 8:
                expected.append((instruction["op"], instruction["a"], instruction["b"], *alu_target(number)))
        assert list(alus) == expected
        assert stateful == tuple(lay.stateful_instruction(row, index) for index in range(2))

        slots = [(generator.randrange(33), generator.getrandbits(c.KEY_BITS)) for _ in range(4)]
        slots = [entry if generator.random() < 0.7 else None for entry in slots]
        bucket = 0
        for position, entry in enumerate(slots):
            if entry is not None:
                bucket |= lay.SLOT.pack(valid=1, key=entry[1], module_id=entry[0]) << (232 * position)
        keys = tuple(None if entry is None else entry[1] | entry[0] << c.KEY_BITS for entry in slots)
        assert slot_keys(bucket) == keys


def test_ternary_index_keeps_order_and_owner():
    generator = random.Random(4)
    tables = StageTables()
    for index in generator.sample(range(c.TERNARY_ENTRIES), 120):
        module = generator.randrange(4)
        mask = generator.getrandbits(c.KEY_BITS)
        key = generator.getrandbits(c.KEY_BITS) & mask
        tables.ternary[index] = lay.TERNARY.pack(valid=generator.randrange(2), key=key, module_id=module, mask=mask)
    for module in range(4):
        expected = []
        for index in range(c.TERNARY_ENTRIES):
            fields = lay.TERNARY.unpack(tables.ternary.get(index, 0))
            if fields["valid"] and fields["module_id"] == module:
                expected.append((index, fields["key"], fields["mask"]))
        assert ternary_entries(tables, module) == expected


# Classification, doc/ingress.rst "Classification"
def classification_image() -> ImageBuilder:
    builder = ImageBuilder()
    builder.vlan_map(105, 5)
    builder.vlan_map(7, 7)
    builder.vlan_map(200, 40)
    builder.vni_map(0, 0x123456, 9)
    builder.vni_map(1, 0x123456, 10)
    builder.vni_map(2, 0x000777, 11)
    for module in (5, 7, 9, 11, 32):
        builder.module_enable(module)
        write_parse_graph(builder, module, 0, *parse_graph())
    return builder


def test_classification_paths():
    model = model_with(classification_image())
    payload = UDP(sport=1000, dport=2000)
    cases = [
        ("VLAN", tagged(105, IP(), payload), 5),
        ("QinQ uses the outer VID", Ether() / Dot1AD(vlan=7) / Dot1Q(vlan=105) / IP() / payload, 7),
        ("VXLAN over IPv4 wins over VLAN, lowest entry", tagged(105, IP(), UDP(dport=4789), VXLAN(vni=0x123456)), 9),
        ("Geneve over IPv6", Ether() / IPv6() / UDP(dport=6081) / GENEVE(vni=0x777), 11),
        ("IPv4 options", Ether() / IP(options=[b"\x01\x01\x01\x00"]) / UDP(dport=4789) / VXLAN(vni=0x777), 11),
        ("a fragment has no UDP", tagged(105, IP(frag=4, proto=17), UDP(dport=4789), VXLAN(vni=0x777)), 5),
        ("unknown VNI falls back to VLAN", tagged(105, IP(), UDP(dport=4789), VXLAN(vni=5)), 5),
        ("invalid module stored invalid", tagged(200, IP(), payload), 32),
        ("untagged without a default", Ether() / IP() / payload, 32),
    ]
    for name, packet, module in cases:
        outcome = model.receive(pad(packet, 60))
        reason = c.DROP_UNCLASSIFIED if module == 32 else None
        assert (outcome.module, outcome.reason) == (module, reason), name
        print(f"{name}: module {outcome.module}")

    # The port default catches untagged frames once it is valid
    builder = ImageBuilder()
    builder.port_default(0, 32)
    model.apply_records(builder.records)
    outcome = model.receive(pad(Ether() / IP() / payload, 60))
    assert (outcome.module, outcome.reason) == (32, None)


# Drop reasons and counters, doc/interface.rst "Drop reasons"
def test_ingress_drop_reasons_in_order():
    builder = classification_image()
    builder.vlan_map(106, 6)
    builder.vlan_map(108, 8)
    builder.reserved_port(7000)
    builder.module_enable(8)
    write_parse_graph(builder, 8, 0, *parse_graph())
    builder.policer(8, packet_rate=0, packet_burst=2)
    builder.buffer_quota(7, 0)
    model = model_with(builder)
    frame = pad(tagged(105, IP(), UDP(dport=80)), 100)

    assert model.receive(pad(Ether() / IP(), 60)).reason == c.DROP_UNCLASSIFIED
    assert model.receive(pad(tagged(106, IP()), 60)).reason == c.DROP_MODULE_DISABLED
    assert model.receive(pad(tagged(105, IP(), UDP(dport=7000)), 60)).reason == c.DROP_RESERVED_PORT
    # Drop mode comes before the reserved port, MAC error before the length
    model.apply_records([records.Record(c.OP_DROP_ON, module=5)])
    assert model.receive(pad(tagged(105, IP(), UDP(dport=7000)), 60)).reason == c.DROP_MODULE_RELOAD
    model.apply_records([records.Record(c.OP_DROP_OFF, module=5)])
    assert model.receive(frame[:59], mac_error=True).reason == c.DROP_MAC_ERROR
    assert model.receive(frame[:59]).reason == c.DROP_RUNT
    assert model.receive(pad(tagged(105, IP()), 9213)).reason == c.DROP_OVERSIZE
    assert model.receive(pad(tagged(105, IP()), 9212)).reason is None
    assert model.receive(pad(tagged(7, IP()), 60)).reason == c.DROP_BUFFER_QUOTA
    reasons = [model.receive(pad(tagged(108, IP()), 60)).reason for _ in range(4)]
    assert reasons == [None, None, c.DROP_PPS_POLICER, c.DROP_PPS_POLICER]

    # Counters of module 5: received and dropped by reason
    counters = model.counters[5]
    assert counters[c.COUNTER_RX_PACKETS] == 6
    assert counters[c.COUNTER_RX_BYTES] == 60 + 60 + 59 + 59 + 9213 + 9212
    for reason in (c.DROP_RESERVED_PORT, c.DROP_MODULE_RELOAD, c.DROP_MAC_ERROR, c.DROP_RUNT, c.DROP_OVERSIZE):
        assert counters[3 + reason] == 1
    assert model.counters[32][3 + c.DROP_UNCLASSIFIED] == 1
    assert model.counters[6][3 + c.DROP_MODULE_DISABLED] == 1


def test_policer_fractional_rate():
    """A byte bucket of 100 bytes filling at 1.5 bytes per cycle."""
    builder = classification_image()
    builder.policer(5, byte_rate=3 << 15, byte_burst=100)
    model = model_with(builder)
    frame = pad(tagged(105, IP()), 60)

    # Checked three cycles after the last beat: a full bucket pays 60 of its 100 tokens
    assert model.receive(frame, beats=[1000]).reason is None
    assert model.policers.byte[5].seen(1004) == 40 * 65536
    assert model.receive(frame, beats=[1001]).reason == c.DROP_BPS_POLICER
    # 59.5 tokens at the check of cycle 1017, 61 at cycle 1018
    assert model.receive(frame, beats=[1014]).reason == c.DROP_BPS_POLICER
    assert model.receive(frame, beats=[1015]).reason is None


def test_pipeline_drop_reasons():
    builder = classification_image()
    for module in (9, 11):
        builder.vlan_map(100 + module, module)
    # Module 9: a stateful ALU with no words, module 11: a partition past the table end
    builder.segment(3, 9, 0, default_action=4)
    builder.vliw(3, 9, 0, 4, vliw_row(stateful=({"op": "add", "operand": 0x41}, None)))
    builder.segment(0, 11, 0, exact_base=1020, exact_count=16, default_action=0)
    builder.key_mask(0, 11, 0, key_bits(h0=0xFFFF))
    builder.key_extract(0, 11, 0, h0_sel=0)
    write_parse_graph(builder, 11, 0, *parse_graph({0: (("H0", 0),)}))
    model = model_with(builder)
    assert model.receive(pad(tagged(109, IP()), 60)).reason == c.DROP_STATEFUL_RANGE

    # The hash decides which destination MACs leave the partition
    reasons = set()
    for value in range(64):
        mac = value << 40
        buckets = bucket_numbers(key_bits(h0=mac >> 32) | 11 << c.KEY_BITS, 1020, 16)
        expected = c.DROP_PARTITION if max(buckets) >= 1024 else None
        outcome = model.receive(pad(tagged(111, IP(), dst=mac_text(mac)), 60))
        assert outcome.reason == expected
        reasons.add(outcome.reason)
    assert reasons == {None, c.DROP_PARTITION}

    # A module whose parse program was never written drops with a parse error
    builder = ImageBuilder()
    builder.vlan_map(106, 6)
    builder.module_enable(6)
    model.apply_records(builder.records)
    assert model.receive(pad(tagged(106, IP()), 60)).reason == c.DROP_PARSE_ERROR


def test_parse_limits():
    """A header past the frame end is a parse error, doc/parser.rst "Parse errors"."""
    builder = classification_image()
    states = {0: state_row(128)}
    write_parse_graph(builder, 5, 0, states, [transition_row(state_mask=0, accept=True)])
    model = model_with(builder)
    assert model.receive(pad(tagged(105, IP()), 127)).reason == c.DROP_PARSE_ERROR
    assert model.receive(pad(tagged(105, IP()), 128)).reason is None
    # A walk that never accepts
    builder = ImageBuilder()
    write_parse_graph(builder, 5, 0, {0: state_row(0)}, [transition_row(state_mask=0, next_state=0)])
    model.apply_records(builder.records)
    assert model.receive(pad(tagged(105, IP()), 60)).reason == c.DROP_PARSE_ERROR


# Tenant programs
def program_model(program, **options):
    builder = ImageBuilder()
    builder.vlan_map(100 + program.module, program.module)
    builder.module_enable(program.module)
    build_image([program], builder)
    return model_with(builder, instant_egress=True, **options)


def test_l2_forwarding():
    macs = {0x020000000011: 1, 0x020000000022: 2}
    model = program_model(L2Forward(4, 2, macs))
    for mac in macs:
        frame = pad(tagged(104, IP(), TCP(), dst=mac_text(mac)), 80)
        outcome = model.receive(frame)
        assert outcome.packet == frame
    assert model.receive(pad(tagged(104, IP(), TCP(), dst="02:00:00:00:00:33"), 80)).reason == c.DROP_PROGRAM


def test_acl():
    rules = [
        (dict(destination_ip=0x0A000001, destination_mask=0xFFFFFFFF), True),
        (dict(source_ip=0x0A010000, source_mask=0xFFFF0000, protocol=6), False),
        (dict(protocol=6, port=22), True),
    ]
    model = program_model(Acl(1, 5, rules))
    cases = [
        (IP(src="10.9.0.1", dst="10.0.0.1") / TCP(dport=80), c.DROP_PROGRAM),
        (IP(src="10.1.2.3", dst="10.0.0.2") / TCP(dport=22), None),
        (IP(src="10.9.2.3", dst="10.0.0.2") / TCP(dport=22), c.DROP_PROGRAM),
        (IP(src="10.9.2.3", dst="10.0.0.2") / UDP(dport=22), None),
    ]
    for packet, reason in cases:
        assert model.receive(pad(tagged(101, packet), 64)).reason == reason


def test_ipv4_rewrite_checksums():
    routes = {0x0A000005: (0x02AA00000001, 0x0A000005), 0x0A000006: (0x02AA00000002, 0x0A800006)}
    model = program_model(Ipv4Router(2, 7, routes))
    generator = random.Random(2)
    for destination, (mac, new_destination) in routes.items():
        for layer in (TCP(sport=1234, dport=80), UDP(sport=1234, dport=53), UDP(sport=1, dport=2, chksum=0)):
            ip = IP(src="10.1.1.1", dst=ip_text(destination), ttl=generator.randrange(2, 255))
            packet = tagged(102, ip, layer / bytes(range(40)))
            for size in (60, 250, 1000):
                outcome = model.receive(pad(packet, size))
                out = Ether(outcome.packet)
                assert out.dst == mac_text(mac)
                assert out[IP].ttl == ip.ttl - 1
                assert out[IP].dst == ip_text(new_destination)
                assert checksums_hold(outcome.packet), f"{out!r}"
                if isinstance(layer, UDP) and layer.chksum == 0:
                    assert out[UDP].chksum == 0
    assert model.receive(pad(tagged(102, IP(dst="10.0.0.7"), TCP()), 60)).reason == c.DROP_PROGRAM


def test_vxlan_decapsulation():
    model = program_model(VxlanDecap(3, 1, [0x1234]))
    inner = Ether(dst="02:00:00:00:00:05") / IP(src="1.1.1.1", dst="2.2.2.2") / TCP(dport=80) / bytes(30)
    # A tag would move the inner Ethernet header to parse step 5, so the frame is untagged
    outer = Ether() / IP(src="9.9.9.9", dst="8.8.8.8") / UDP(sport=5555, dport=4789, chksum=0) / VXLAN(vni=0x1234)
    frame = bytes(outer / inner)
    builder = ImageBuilder()
    builder.port_default(0, 3)
    model.apply_records(builder.records)
    outcome = model.receive(frame)
    assert outcome.packet == bytes(inner)
    assert model.receive(bytes(Ether() / IP() / UDP(dport=4789) / VXLAN(vni=0x999) / inner)).reason == c.DROP_PROGRAM


def test_vxlan_encapsulation():
    tunnels = {0x020000000077: (0xC0A80009, 0xABCDE)}
    model = program_model(VxlanEncap(6, 4, tunnels))
    for size in (60, 192, 193, 206, 256, 257, 1500, 9212):
        frame = pad(tagged(106, IP(src="10.1.1.1", dst="10.2.2.2"), TCP(), dst="02:00:00:00:00:77"), size)
        outcome = model.receive(frame)
        assert len(outcome.packet) == size + 50
        out = Ether(outcome.packet)
        assert out.dst == mac_text(ENCAP_OUTER_MAC)
        assert out[IP].src == ip_text(ENCAP_SOURCE_IP) and out[IP].dst == "192.168.0.9"
        assert out[IP].len == size + 50 - 14 and out[UDP].len == size + 50 - 34
        assert out[VXLAN].vni == 0xABCDE
        assert outcome.packet[50:] == frame
        assert checksums_hold(outcome.packet[:50] + frame[:64])
    # A miss forwards the frame unchanged
    frame = pad(tagged(106, IP(), TCP(), dst="02:00:00:00:00:78"), 60)
    assert model.receive(frame).packet == frame


def test_pass_through_keeps_bytes():
    model = program_model(PassThrough(8, 0))
    generator = random.Random(3)
    for size in (60, 129, 256, 257, 4000):
        frame = pad(tagged(108, IP(), UDP(), bytes(generator.randbytes(20))), size)
        assert model.receive(frame).packet == frame


def test_cuckoo_placement_fills_a_partition():
    """120 keys in 16 buckets of two ways and a stash of four, every one found."""
    macs = {0x020000000000 | index * 7919: 1 for index in range(120)}
    program = L2Forward(4, 2, macs)
    program.stash = 4
    model = program_model(program)
    hits = {"exact": 0, "stash": 0}
    for mac in macs:
        outcome = model.receive(pad(tagged(104, IP(), dst=mac_text(mac)), 60))
        assert outcome.reason is None
        hits["stash" if "stash" in outcome.trace[3][1] else "exact"] += 1
    print(f"placed {hits}")


def test_buffer_quota_and_full():
    """Jumbo frames with no host credit until the buffer refuses them, doc/buffer.rst "Admission"."""
    builder = ImageBuilder()
    for module in range(6):
        builder.vlan_map(100 + module, module)
        builder.module_enable(module)
        write_parse_graph(builder, module, 0, *parse_graph())
    model = model_with(builder)

    def jumbo(module):
        return model.receive(pad(tagged(100 + module, IP()), 9212)).reason

    # Module 0 alone stops at the dynamic threshold of alpha 8
    answers = [jumbo(0) for _ in range(204)]
    assert answers[:203] == [None] * 203 and answers[203] == c.DROP_BUFFER_QUOTA
    # Module 1 gets 22 more, modules 2 and 3 one each, module 4 finds the buffer full
    answers = [jumbo(1) for _ in range(23)]
    assert answers[:22] == [None] * 22 and answers[22] == c.DROP_BUFFER_QUOTA
    assert [jumbo(2), jumbo(3), jumbo(4)] == [None, None, c.DROP_BUFFER_FULL]
    assert model.receive(pad(tagged(105, IP()), 60)).reason is None
    assert model.buffer.totals() == (0, 203 * 36 + 22 * 36 + 2 * 36 + 1)


def quota_model(quotas: dict, **options) -> BlockModel:
    builder = ImageBuilder()
    for module, cells in quotas.items():
        builder.vlan_map(100 + module, module)
        builder.module_enable(module)
        write_parse_graph(builder, module, 0, *parse_graph())
        builder.buffer_quota(module, cells, 7)
    return model_with(builder, **options)


def short_frames(module: int, count: int) -> list:
    return [pad(tagged(100 + module, IP(id=number)), 60) for number in range(count)]


def test_open_admission_follows_the_block():
    """A request at the quota while a cell may be freed takes either answer, and the block's choice is followed."""
    model = quota_model({0: 2})
    frames = short_frames(0, 4)
    first, second = (model.receive(frame, beats=[cycle]) for frame, cycle in zip(frames, (100, 110)))
    assert (first.reason, second.reason) == (None, None)

    # The first packet's cells may come back from its enqueue to 4 cycles after its last beat
    model.credit(0, 10, 150)
    third = model.receive(frames[2], beats=[250])
    fourth = model.receive(frames[3], beats=[260])
    assert third.undecided and fourth.undecided
    assert third.choices == {c.DROP_BUFFER_QUOTA} and fourth.choices == {c.DROP_BUFFER_QUOTA}
    assert model.pending() == 2 and model.undecided_count() == 2

    # The block sends the first two and the fourth, so the third was refused
    for frame, cycle in zip((frames[0], frames[1], frames[3]), (300, 310, 400)):
        assert model.transmitted(0, cycle, data=frame).packet == frame
    assert third.reason == c.DROP_BUFFER_QUOTA and not third.undecided
    assert fourth.reason is None and not fourth.undecided
    assert model.counters[0][3 + c.DROP_BUFFER_QUOTA] == 1
    assert model.counters[0][c.COUNTER_TX_PACKETS] == 3
    assert model.undecided_count() == 0 and model.pending() == 0


def test_open_admission_taken_as_granted():
    """The same requests with the third packet sent: the fourth leaves later or was dropped at the end."""
    model = quota_model({0: 2})
    frames = short_frames(0, 4)
    for frame, cycle in zip(frames[:2], (100, 110)):
        model.receive(frame, beats=[cycle])
    model.credit(0, 10, 150)
    third = model.receive(frames[2], beats=[250])
    fourth = model.receive(frames[3], beats=[260])
    for frame, cycle in zip(frames[:3], (300, 310, 320)):
        model.transmitted(0, cycle, data=frame)
    assert third.reason is None and fourth.undecided

    # With the buffer empty the fourth was refused
    model.close_undecided()
    assert fourth.reason == c.DROP_BUFFER_QUOTA and model.undecided_count() == 0
    model.buffer.settle(5000)
    assert model.buffer.totals() == (0, 0) and not model.buffer.tokens


def test_open_admission_leaves_other_modules_exact():
    """A module without credit at its quota is refused exactly while another module's answers are open."""
    model = quota_model({0: 2, 1: 1})
    frames = short_frames(0, 3)
    blocked = short_frames(1, 2)
    for frame, cycle in zip(frames[:2], (100, 110)):
        model.receive(frame, beats=[cycle])
    model.credit(0, 10, 150)
    assert model.receive(frames[2], beats=[250]).undecided
    assert model.receive(blocked[0], beats=[260]).reason is None
    refused = model.receive(blocked[1], beats=[270])
    assert refused.reason == c.DROP_BUFFER_QUOTA and not refused.undecided

    # The open packet is carried apart, and as admitted it adds nothing past the quota
    assert len(model.buffer.tokens) == 1
    assert model.buffer.usage(0, with_pending=False) == 2 and model.buffer.usage(0) == 2


def test_quota_refusal_between_the_readings():
    """After a release a quota refusal can hold with part of the frees made, though neither reading gives it."""
    buffer = BufferModel([c.N_CELLS] * c.N_MODULES, [7] * c.N_MODULES)
    fewest = Counts(reserved=0, held=7000, usage=100, released=True)
    most = Counts(reserved=0, held=8190, usage=100, released=True)
    assert buffer.judge(0, 1, fewest) == {ADMIT_FULL, ADMIT_OK}
    assert buffer.judge(0, 1, most) == {ADMIT_FULL}

    # The most held cells at which a bounded bank still takes one cell
    between = buffer.between(1, 0, fewest, most)
    assert between.held == 8188 and between.usage == 100
    assert buffer.judge(0, 1, between) == {ADMIT_FULL, ADMIT_QUOTA}

    # Before any release the banks are exact and nothing lies between
    assert buffer.between(1, 0, Counts(0, 7000, 100, False), Counts(0, 8190, 100, False)) is None


def test_open_drop_reasons_from_counters():
    """Drops that could be quota or buffer full take their reasons from the block's counters."""
    model = quota_model({0: 2})
    both = {c.DROP_BUFFER_QUOTA, c.DROP_BUFFER_FULL}
    outcomes = [Outcome(number, 0, None, choices=set(choices)) for number, choices in enumerate((both, {c.DROP_BUFFER_FULL}, both))]
    for outcome in outcomes:
        model.hold_open(outcome)
    assert model.undecided_count() == 2 and model.counters[0][3 + c.DROP_BUFFER_FULL] == 1
    model.resolve_drops(0, {c.DROP_BUFFER_QUOTA: 2, c.DROP_BUFFER_FULL: 1})
    assert [outcome.reason for outcome in outcomes] == [c.DROP_BUFFER_QUOTA, c.DROP_BUFFER_FULL, c.DROP_BUFFER_QUOTA]
    assert model.counters[0][3 + c.DROP_BUFFER_FULL] == 1 and not model.unresolved[0]

    # Counters that no assignment meets leave the drop open, so the counter check fails
    extra = model.hold_open(Outcome(3, 0, None, choices=set(both)))
    model.resolve_drops(0, {c.DROP_BUFFER_QUOTA: 2, c.DROP_BUFFER_FULL: 1})
    assert model.unresolved[0] == [extra] and extra.reason is None


def test_switch_long_request_before_a_shorter_frame():
    """A long frame asks at its second word, so a short frame of another port that ends first sees its reservation."""
    model = quota_model({0: 37}, outputs=4)
    long_frame = pad(tagged(100, IP(id=1)), 1000)
    short_frame = pad(tagged(100, IP(id=2)), 60)
    words = list(range(100, 132, 4))

    # The long request and its first payload cell come before the short frame's end
    start = model.start_long(long_frame, beats=words[:2])
    assert start.request == 106 and start.answers == [ADMIT_OK]
    model.advance_long(start, words[:4])
    assert model.buffer.totals() == (36, 1)
    short = model.receive(short_frame, beats=[110], port=1)
    assert short.reason == c.DROP_BUFFER_QUOTA

    # The long frame ends with its three payload cells and one header cell
    outcome = model.receive(long_frame, beats=words, started=start)
    assert outcome.reason is None and outcome.buffer.cells == 4
    model.buffer.settle(1000)
    assert model.buffer.totals() == (0, 4)


def test_switch_long_request_behind_a_short_one():
    """A long request in the cycle of a short request of another port is made in the next cycle, after it."""
    model = quota_model({1: 37}, outputs=4)
    short = model.receive(pad(tagged(101, IP(id=1)), 60), beats=[200], port=1)
    assert short.reason is None
    start = model.start_long(pad(tagged(101, IP(id=2)), 1000), beats=[197, 201], port=2)
    assert start.request == 204 and start.answers == [ADMIT_QUOTA]

    # The NIC build has one port, so its requests never meet and keep their cycles
    model = quota_model({1: 37})
    assert model.start_long(pad(tagged(101, IP(id=2)), 1000), beats=[197, 201]).request == 203


def test_commit_switches_bank():
    builder = ImageBuilder()
    builder.vlan_map(105, 5)
    builder.module_enable(5)
    write_parse_graph(builder, 5, 0, *parse_graph())
    write_parse_graph(builder, 5, 1, {0: state_row(14)}, [transition_row(state_mask=0, accept=True)])
    builder.segment(0, 5, 1, default_action=1)
    builder.vliw(0, 5, 1, 1, vliw_row({"M1": ("or", 17, 0x41)}))
    model = model_with(builder)
    frame = pad(tagged(105, IP()), 60)
    assert model.receive(frame).reason is None
    model.apply_records([records.Record(c.OP_COMMIT, module=5)])
    outcome = model.receive(frame)
    assert (outcome.bank, outcome.reason) == (1, c.DROP_PROGRAM)


def test_parser_ecc_log():
    """Double-bit errors in parse program rows, doc/parser.rst "Errors, maintenance and configuration"."""
    builder = ImageBuilder()
    builder.vlan_map(105, 5)
    builder.module_enable(5)
    states, transitions = parse_graph()
    write_parse_graph(builder, 5, 0, states, transitions)
    write_parse_graph(builder, 5, 1, states, transitions)
    model = model_with(builder)
    frame = pad(tagged(105, IP()), 60)

    def rewrite(resource, bank, index, double):
        table = model.config.parse_state if resource == c.RES_PARSE_STATE else model.config.parse_trans
        model.arm_injection(resource, double=double, single=not double)
        rows = ImageBuilder()
        rows.write(resource, table.get((5, bank, index), 0), module=5, bank=bank, index=index)
        model.apply_records(rows.records)

    # A single-bit error is corrected and logs nothing
    rewrite(c.RES_PARSE_TRANS, 0, 3, double=False)
    assert model.receive(frame).reason is None
    assert model.ecc_log is None and not model.ecc_double_modules

    # A transition row, then a state row of a higher index, which is named first
    rewrite(c.RES_PARSE_TRANS, 0, 9, double=True)
    assert model.receive(frame).reason == c.DROP_ECC
    assert model.ecc_log == (c.RES_PARSE_TRANS, 9 * 128 + 5 * 2, 5)
    rewrite(c.RES_PARSE_STATE, 0, 12, double=True)
    assert model.receive(frame).reason == c.DROP_ECC
    assert model.ecc_log == (c.RES_PARSE_STATE, 12 * 128 + 5 * 2, 5)
    assert model.ecc_double_modules == {5}

    # The other bank is clean until its own row is hit
    model.apply_records([records.Record(c.OP_COMMIT, module=5)])
    assert model.receive(frame).reason is None
    rewrite(c.RES_PARSE_TRANS, 1, 31, double=True)
    assert model.receive(frame).reason == c.DROP_ECC
    assert model.ecc_log == (c.RES_PARSE_TRANS, 31 * 128 + 5 * 2 + 1, 5)


# Stateful operations, doc/interface.rst "Stateful operations"
def stats(model, vlan, command, index, value, size=60):
    outcome = model.receive(stats_frame(vlan, command, index, value, size))
    if outcome.reason is not None:
        return outcome.reason
    assert checksums_hold(outcome.packet)
    return stats_fields(outcome.packet)[2:]


def test_flow_counters_and_reads():
    counter = FlowCounter(6, 3)
    model = program_model(counter)
    packets, total = 0, 0
    for size in (60, 61, 128, 1000, 9212, 60):
        packets += 1
        total += size
        assert stats(model, 106, COUNT, 5, 0xABCD, size) == (packets, total)
    assert stats(model, 106, COUNT_RETURN_OLD, 5, 0) == (packets, 0)
    assert stats(model, 106, COUNT_BYTES_ONLY, 5, 0, 200) == (0, total + 200)
    assert stats(model, 106, COUNT_READ, 5, 0x1234) == (packets + 1, total + 200)
    assert stats(model, 106, COUNT_READ, 6, 0x1234) == (0, 0)
    memory = model.config.stages[3].stateful
    assert memory[0][counter.address(0, 5)] == packets + 1
    assert memory[1][counter.address(1, 5)] == total + 200

    # The stage before masks the length out of M0, so the module ID is not counted
    assert stats(model, 106, COUNT, 7, 0) == (1, 60)
    assert memory[1][counter.address(1, 7)] == 60


def test_stateful_double_bit_error():
    """A word in error drops the packets whose instruction uses it, doc/stage.rst "Stateful addresses"."""
    counter = FlowCounter(6, 3)
    model = program_model(counter)
    assert stats(model, 106, COUNT, 5, 0) == (1, 60)

    def write_word(alu, value, double):
        model.arm_injection(c.RES_STATEFUL, stage=3, double=double)
        words = ImageBuilder()
        words.stateful_word(3, alu, counter.address(alu, 5), value, module=6)
        model.apply_records(words.records)

    # Array 0 in error, so only the commands that use ALU 0 are dropped
    write_word(0, 1, double=True)
    assert stats(model, 106, COUNT, 5, 0) == c.DROP_ECC
    assert model.ecc_log == (0x40 + 8 * 3 + 7, counter.address(0, 5), 6)
    assert stats(model, 106, COUNT_BYTES_ONLY, 5, 0, 100) == (0, 160)
    assert stats(model, 106, COUNT, 6, 0) == (1, 60)

    # Both arrays in error, ALU 0 named first
    write_word(1, 160, double=True)
    assert stats(model, 106, COUNT, 5, 0) == c.DROP_ECC
    assert model.ecc_log == (0x40 + 8 * 3 + 7, counter.address(0, 5), 6)
    assert stats(model, 106, COUNT_BYTES_ONLY, 5, 0) == c.DROP_ECC
    assert model.ecc_log == (0x40 + 8 * 3 + 7, 32768 + counter.address(1, 5), 6)

    # Clean writes end the drops
    write_word(0, 1, double=False)
    write_word(1, 160, double=False)
    assert stats(model, 106, COUNT, 5, 0) == (2, 220)
    assert model.ecc_double_modules == {6}


def stateful_ecc_rows(module: int):
    """ECC_LOG of a double-bit error in word 5 of each stateful array in stage 0, and the rows that doc/stage.rst gives."""
    chain = StatefulChain(module)
    model = program_model(chain)
    logs, expected = [], []
    for alu in range(2):
        address = chain.partitions[0].stateful_offset[alu] + 5
        for double in (True, False):
            model.arm_injection(c.RES_STATEFUL, stage=0, double=double)
            words = ImageBuilder()
            words.stateful_word(0, alu, address, 0, module=module)
            model.apply_records(words.records)
            if double:
                assert stats(model, 100 + module, 1, 5, 0) == c.DROP_ECC
                logs.append(model.ecc_log)
        expected.append((0x40 + 7, alu * 32768 + address, module))
    return logs, expected


STATEFUL_ECC_ROWS = """
from dv.model.mns_model import constants as c
from dv.model.test_model import stateful_ecc_rows

assert c.STATEFUL_WORDS == 1024
logs, expected = stateful_ecc_rows(1)
print("reduced sizes, ECC_LOG of each stateful array", logs)
assert logs == expected, expected
"""


def test_stateful_ecc_row_at_both_sizes():
    """A stateful word's ECC row is alu * 32768 + address at the full and the reduced sizes, doc/stage.rst "RAM numbers"."""
    logs, expected = stateful_ecc_rows(1)
    print("full size, ECC_LOG of each stateful array", logs)
    assert logs == expected
    run_small(STATEFUL_ECC_ROWS)


def test_tracker_operations():
    tracker = Tracker(8, 0, initial=[(0, 2, 0xFFFF_FFF0)])
    model = program_model(tracker)

    # Saturating add reaches all ones and stays there
    assert stats(model, 108, TRACK_SATURATE_ONLY, 2, 0x0F) == (0xFFFF_FFFF, 0)
    assert stats(model, 108, TRACK_SATURATE_ONLY, 2, 1) == (0xFFFF_FFFF, 0)
    assert stats(model, 108, TRACK_SATURATE, 1, 0xFFFF_FFFE) == (0xFFFF_FFFE, 0)
    assert stats(model, 108, TRACK_SATURATE, 1, 3) == (0xFFFF_FFFF, 0xFFFF_FFFE)

    # Conditional write on value > 0x80000000, old word returned by command 1, new by command 5
    assert stats(model, 108, TRACK_WRITE_ONLY, 3, 0x8000_0000) == (0x8000_0000, 0)
    assert stats(model, 108, TRACK_WRITE_ONLY, 3, 0x8000_0001) == (0x8000_0001, 0x8000_0001)
    assert stats(model, 108, TRACK_SATURATE, 4, 0x9000_0000) == (0x9000_0000, 0)
    assert stats(model, 108, TRACK_SATURATE, 4, 0x10) == (0x9000_0010, 0x9000_0000)
    assert stats(model, 108, TRACK_READ, 4, 0) == (0x9000_0010, 0x9000_0000)

    # Minimum and maximum, from words that start at zero
    assert stats(model, 108, TRACK_MIN_MAX, 5, 70) == (0, 70)
    assert stats(model, 108, TRACK_MIN_MAX, 5, 20) == (0, 70)
    assert stats(model, 108, TRACK_MIN_MAX, 2, 20) == (20, 20)
    assert stats(model, 108, TRACK_MIN_MAX, 2, 30) == (20, 30)

    # Returns land after the container ALUs, ALU 1 last
    assert stats(model, 108, TRACK_RETURN_ORDER, 4, 0) == (0x9000_0000, 7)

    # Other commands run no stateful ALU
    assert stats(model, 108, COMMAND_NONE, 4, 0x55) == (0x55, 0)
    assert stats(model, 108, 0x77, 4, 0x55) == (0x55, 0)


def test_stateful_same_word_in_sequence():
    """Updates of one word follow each other in arrival order, whatever the operation."""
    tracker = Tracker(8, 5)
    model = program_model(tracker)
    generator = random.Random(11)
    words = [0, 0]
    for _ in range(500):
        command = generator.choice((TRACK_SATURATE, TRACK_MIN_MAX, TRACK_SATURATE_ONLY, TRACK_WRITE_ONLY))
        value = generator.choice((generator.getrandbits(32), generator.getrandbits(4)))
        old = list(words)
        if command in (TRACK_SATURATE, TRACK_SATURATE_ONLY):
            words[0] = min(words[0] + value, 0xFFFF_FFFF)
        if command == TRACK_MIN_MAX:
            words = [min(words[0], value), max(words[1], value)]
        if command in (TRACK_SATURATE, TRACK_WRITE_ONLY) and value > 0x8000_0000:
            words[1] = value
        expected = {
            TRACK_SATURATE: (words[0], old[1]),
            TRACK_MIN_MAX: tuple(words),
            TRACK_SATURATE_ONLY: (words[0], 0),
            TRACK_WRITE_ONLY: (value, words[1]),
        }[command]
        assert stats(model, 108, command, 9, value) == expected
    chains = {}
    for _, update in model.stateful_log:
        key = (update.alu, update.address)
        assert chains.get(key, 0) == update.old
        chains[key] = update.new


def test_stateful_range_limit():
    """Index range - 1 is served, the range itself drops, a packet without a stateful ALU never drops."""
    counter = FlowCounter(6, 2, words=(16, 8))
    model = program_model(counter)
    assert stats(model, 106, COUNT, 7, 0) == (1, 60)
    assert stats(model, 106, COUNT, 8, 0) == c.DROP_STATEFUL_RANGE
    assert stats(model, 106, COUNT_RETURN_OLD, 15, 0) == (0, 0)
    assert stats(model, 106, COUNT_RETURN_OLD, 16, 0) == c.DROP_STATEFUL_RANGE
    assert stats(model, 106, COUNT_BYTES_ONLY, 8, 0) == c.DROP_STATEFUL_RANGE
    for index in (8, 16, 0xFFFF):
        assert stats(model, 106, COMMAND_NONE, index, 3) == (3, 0)
    assert not model.config.stages[2].stateful[1].get(counter.address(1, 8))

    # Offset plus index must stay below 32,768 even inside the range
    builder = ImageBuilder()
    builder.segment(2, 6, 0, ternary_base=0, ternary_count=4, sf0_offset=32760, sf0_range=16, sf0_container=9)
    model.apply_records(builder.records)
    assert stats(model, 106, COUNT_RETURN_OLD, 7, 0) == (0, 0)
    assert stats(model, 106, COUNT_RETURN_OLD, 8, 0) == c.DROP_STATEFUL_RANGE
    assert model.config.stages[2].stateful[0][32767] == 1


# DWRR, doc/egress.rst "Scheduling"
def dwrr_run(weights, packets, blocked=()):
    scheduler = EgressScheduler()
    generator = random.Random(7)
    for module, weight in weights.items():
        scheduler.quantum[module] = 9216 * weight
        scheduler.post_credits(module, 65535)
        for _ in range(packets):
            scheduler.enqueue(module, generator.choice((60, 64, 200, 576, 1500, 4000, 9212)))
    for module in blocked:
        scheduler.quantum[module] = 9216
        for _ in range(packets):
            scheduler.enqueue(module, 1500)
    delivered = {module: 0 for module in weights}
    sent = 0
    while sent < packets:
        decision = scheduler.decide()
        if decision:
            module, length, _ = decision
            delivered[module] += length
            sent += 1
    return delivered


def test_dwrr_shares_1_2_4_8():
    weights = {0: 1, 1: 2, 2: 4, 3: 8}
    delivered = dwrr_run(weights, 20000)
    total = sum(delivered.values())
    for module, weight in weights.items():
        share = delivered[module] / total
        target = weight / sum(weights.values())
        print(f"module {module}: share {share:.4f}, target {target:.4f}")
        assert abs(share - target) <= 0.03 * target


def test_dwrr_blocked_tenant_moves_no_one():
    weights = {0: 1, 1: 2, 2: 4, 3: 8}
    alone = dwrr_run(weights, 20000)
    beside = dwrr_run(weights, 20000, blocked=(9,))
    for module in weights:
        assert abs(beside[module] - alone[module]) <= 0.01 * alone[module]


def test_dwrr_rules():
    scheduler = EgressScheduler()
    scheduler.quantum[2] = 100
    scheduler.quantum[4] = 0
    for module in (2, 4, 5):
        scheduler.post_credits(module, 10)
    scheduler.enqueue(2, 250)
    scheduler.enqueue(4, 60)
    scheduler.enqueue(5, 60)
    # A small quantum costs one decision per visit, a zero quantum is never served
    order = [scheduler.decide() for _ in range(8)]
    assert [decision[0] for decision in order if decision] == [5, 2]
    # No credit, no packet
    scheduler.enqueue(7, 60)
    assert all(scheduler.decide() is None for _ in range(4))
    scheduler.post_credits(7, 1)
    assert scheduler.decide()[0] == 7


# Reduced sizes, in a process of their own because the model reads MNS_LAYOUT_SMALL at import
def run_small(code: str) -> str:
    repository = Path(__file__).resolve().parents[2]
    environment = dict(os.environ, MNS_LAYOUT_SMALL="1", PYTHONPATH=str(repository))
    result = subprocess.run(
        [sys.executable, "-c", code], cwd=repository, env=environment, capture_output=True, text=True, timeout=600
    )
    print(result.stdout)
    assert result.returncode == 0, result.stderr[-4000:]
    return result.stdout


def test_small_tenant_image_is_current():
    """The committed reduced-size image, regenerate it with MNS_LAYOUT_SMALL=1 python -m dv.model.traffic."""
    text = run_small("import sys\nfrom dv.model.traffic import tenant_image\nsys.stdout.write(tenant_image())")
    assert SMALL_TENANT_IMAGE.read_text() == text


SMALL_TRAFFIC = """
import random
from collections import Counter
from dv.model.mns_model import BlockModel, constants as c, layouts as lay
from dv.model.mns_model.records import read_image
from dv.model.traffic import frame_for, random_size, tenant_set

# Check the sizes and row widths
assert (c.N_MODULES, c.OPERATOR_MODULE, c.N_CELLS, c.VNI_ENTRIES) == (3, 2, 1024, 4)
assert (c.N_H, c.N_W, c.N_D, c.N_M, c.N_PARSE_STEPS) == (1, 1, 1, 2, 2)
assert (c.ACTION_ROWS, c.ACTION_TERNARY_FIRST, c.STATEFUL_WORDS) == (1030, 1026, 1024)
assert (lay.VLIW_ROW_BITS, lay.BUCKET_ROW_BITS, lay.SEGMENT.width, lay.PARSE_STATE.width) == (106, 464, 103, 74)

# Run random frames of the tenant set through the model
model = BlockModel(credits_unlimited=True, instant_egress=True)
model.load_words(read_image("dv/tests/cases/tenants_small.img"))
assert not model.mgmt_errors
generator = random.Random(2)
tenants = tenant_set(1)
outcomes = Counter()
cycle = 100
for _ in range(600):
    tenant = generator.choice(tenants)
    frame = frame_for(tenant, generator, random_size(generator), hit=generator.random() < 0.85)
    beats = list(range(cycle, cycle + -(-len(frame) // c.WORD_BYTES)))
    cycle = beats[-1] + 150
    outcome = model.receive(frame, False, beats=beats)
    outcomes[(tenant.kind, c.DROP_NAMES.get(outcome.reason, "sent"))] += 1
print(sorted(outcomes.items()))

# Every stateful ALU is used, and every kind sends packets
used = {(update.stage, update.alu) for _, update in model.stateful_log}
assert len(used) == 2 * c.N_STAGES, sorted(used)
assert {kind for kind, result in outcomes if result == "sent"} == {"l2", "tracker", "pass"}
"""


def test_small_sizes_and_traffic():
    """Sizes and row widths at MNS_LAYOUT_SMALL=1, and the reduced tenant set's frames through the model."""
    run_small(SMALL_TRAFFIC)
