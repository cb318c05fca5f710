"""Reference model of the egress pass on known packets"""

import random

import pytest
from scapy.layers.inet import IP, TCP, UDP
from scapy.layers.l2 import Dot1Q, Ether
from scapy.layers.vxlan import VXLAN

from dv.model.image import (
    ExactEntry,
    ExactTable,
    ImageBuilder,
    StageAllocator,
    data_slice,
    imm,
    key_bits,
    source,
    vliw_row,
    word_number,
)
from dv.model.mns_model import BlockModel, EgressScheduler, Launch, RecordDecoder, records
from dv.model.mns_model import constants as c
from dv.model.mns_model.egress_pass import held_record
from dv.model.mns_model.stage import EGRESS, h3_hash_bits
from dv.model.programs import (
    ENCAP_OUTER_MAC,
    ENCAP_SOURCE_IP,
    ENCAP_SOURCE_MAC,
    ENCAP_TEMPLATE,
    ETH as ETH_STATE,
    IPV4,
    TCP as TCP_STATE,
    L2Forward,
    PassThrough,
    VxlanDecap,
    VxlanEncap,
    build_image,
    parse_graph,
    stats_parse_graph,
    write_parse_graph,
)
from dv.model.test_model import TENANT_IMAGE, checksums_hold, run_small
from dv.model.traffic import frame_for, ip_text, mac_text, pad, random_size, stats_fields, stats_frame, tenant_set

# Egress rows worked out from the egress resource table: 256 buckets of four slots in two ways, 16 stash entries
EGRESS_TERNARY_ROW = 2064
ACTION_DROP, ACTION_EDIT = 1, 2
M1 = source("M1")
ALL_BITS_32 = 0xFFFFFFFF


def ingress_image(modules, builder=None) -> ImageBuilder:
    """Tenant m on VLAN 100 + m with a pass-through ingress program in stage 0."""
    builder = builder or ImageBuilder()
    for module in modules:
        builder.vlan_map(100 + module, module)
        builder.module_enable(module)
    build_image([PassThrough(module, 0) for module in modules], builder)
    return builder


def match_all(egress: ImageBuilder, stage: int, module: int, row: int, data: int = 0, bank: int = 0, index: int = 0):
    """One ternary entry that every packet of the module hits, with its action row and VLIW row."""
    egress.vliw(stage, module, bank, ACTION_EDIT, row)
    egress.action(stage, EGRESS_TERNARY_ROW + index, ACTION_EDIT, data)
    egress.ternary(stage, index, module, 0, 0)


def model_of(builder: ImageBuilder, **options) -> BlockModel:
    model = BlockModel(**options)
    model.apply_records(builder.records)
    assert not model.mgmt_errors, model.mgmt_errors
    return model


def enqueue(model: BlockModel, frame: bytes):
    outcome = model.receive(frame)
    assert outcome.reason is None, c.DROP_NAMES[outcome.reason]
    return outcome


def launch(model: BlockModel, outcome, delay: int = 2, usage=None, wait: int = 0):
    """Launch the packet with the given queueing delay, wait cycles after its issue allows."""
    cycle = outcome.buffer.enqueue + delay + 2 + wait
    model.launch(outcome.module, cycle, delay=delay, usage=usage)
    print(f"module {outcome.module}: launched in {cycle}, {outcome.egress.treatment}, reason {outcome.egress.reason}")
    return outcome.egress


def tagged_frame(vlan: int, *layers, size: int = 60, dst="02:00:00:00:00:01") -> bytes:
    packet = Ether(dst=dst, src="02:00:00:00:00:02") / Dot1Q(vlan=vlan)
    for layer in layers:
        packet = packet / layer
    return pad(packet, size)


# Records under the egress select, doc/egress_pipeline.rst "Management records"
def test_egress_record_encoding():
    builder = ImageBuilder()
    builder.egress_enable(3, 1)
    builder.egress_view().stateful_word(2, 1, 5, 0x1234, module=3, bank=1)
    builder.egress_view().exact_bucket(1, 1, 7, [None] * 4)
    # Opcode 1, resource 0x04, egress select, module 3, bank 1, one data word
    assert builder.records[0].header() == 0x1041_01C0_0000_0001
    # Stage 2, index 8192 + 5 names word 5 of ALU 1
    assert builder.records[1].header() == 0x1281_41C0_2005_0001
    # Way 1 starts at index 256
    assert builder.records[2].index == 256 + 7
    model = model_of(builder)
    assert model.config.egress.enable == {(3, 1): 1}
    assert model.config.module_enable[3] == 0
    assert model.config.egress.stages[2].stateful[1] == {5: 0x1234}
    assert model.config.stages[2].stateful[1] == {}


def header(resource, stage=0, index=0, length=1, egress=1, opcode=c.OP_WRITE):
    return records.encode_header(opcode, resource, stage, 0, 0, index, length, egress)


@pytest.mark.parametrize(
    "word, cause",
    [
        (header(c.RES_SEGMENT) | 1 << 49, records.CAUSE_ZERO_FIELD),
        (header(c.RES_VLAN_MAP), records.CAUSE_RESOURCE),
        (header(c.RES_POLICER), records.CAUSE_RESOURCE),
        (header(c.RES_EXACT_BUCKET, index=512), records.CAUSE_INDEX),
        (header(c.RES_ACTION, index=2128), records.CAUSE_INDEX),
        (header(c.RES_TERNARY, index=64), records.CAUSE_INDEX),
        (header(c.RES_STATEFUL, index=16384), records.CAUSE_INDEX),
        (header(c.RES_DEPARSE, index=1), records.CAUSE_INDEX),
        (header(c.RES_SEGMENT, stage=4), records.CAUSE_EGRESS_STAGE),
        (header(c.RES_SEGMENT, stage=4, index=1), records.CAUSE_INDEX),
    ],
)
def test_egress_malformed_records(word, cause):
    decoder = RecordDecoder()
    decoder.push(word, True, False)
    decoder.push(0, False, True)
    assert [error.cause for error in decoder.errors] == [cause]


def test_egress_select_ignored_by_control_records():
    decoder = RecordDecoder()
    record = decoder.push(header(0, stage=7, length=0, opcode=c.OP_COMMIT), True, True)
    assert record is not None and not decoder.errors
    # A stage above 3 is legal for an ingress record and for a resource outside the stages
    assert decoder.push(header(c.RES_SEGMENT, stage=7, egress=0), True, False) is None
    assert decoder.push(0, False, True) is not None
    assert decoder.push(header(c.RES_DEPARSE, stage=7), True, False) is None
    assert decoder.push(0, False, True) is not None
    assert not decoder.errors
    # Framing causes are lower than cause 11 and win
    decoder.push(header(c.RES_SEGMENT, stage=5), True, True)
    assert decoder.errors[-1].cause == records.CAUSE_EARLY_LAST


# Pass-through and the egress enable
def test_release_image_passes_every_packet_unchanged():
    """With every egress enable clear the packet leaves as enqueued, also with egress tables loaded."""
    builder = ingress_image([4])
    egress = builder.egress_view()
    write_parse_graph(egress, 4, 0, *parse_graph())
    match_all(egress, 0, 4, vliw_row({"M1": ("or", M1, imm(c.M1_DROP))}))
    egress.segment(0, 4, 0, ternary_count=1)
    model = model_of(builder, credits_unlimited=True)
    for size in (60, 256, 257, 1500):
        frame = tagged_frame(104, IP(src="10.0.0.1", dst="10.0.0.2"), TCP(), size=size)
        outcome = enqueue(model, frame)
        result = launch(model, outcome)
        assert (result.treatment, result.reason, result.packet) == ("passed through", None, frame)
        assert result.correction == 0
        model.transmitted(4, data=frame)
    assert model.counters[4][c.COUNTER_TX_PACKETS] == 4
    assert model.counters[4][c.COUNTER_TX_BYTES] == 60 + 256 + 257 + 1500
    assert model.counters[4][21:27] == [0] * 6


def ecn_program(egress: ImageBuilder, module: int, word: str, threshold: int, bank: int = 0):
    """Mark CE (both ECN bits) when the metadata word is at or above the threshold."""
    write_parse_graph(egress, module, bank, *parse_graph({IPV4: (("H2", 0),)}))
    egress.key_extract(0, module, bank, pred_op=4, pred_a=word_number(word), pred_b_const=1, pred_const=threshold)
    egress.key_mask(0, module, bank, key_bits(predicate=1))
    egress.vliw(0, module, bank, ACTION_EDIT, vliw_row({"H2": ("or", source("H2"), imm(3))}))
    egress.action(0, EGRESS_TERNARY_ROW + module, ACTION_EDIT)
    egress.ternary(0, module, module, key_bits(predicate=1), key_bits(predicate=1))
    egress.segment(0, module, bank, ternary_base=module, ternary_count=1)


def ecn_frame(vlan: int, size: int = 100) -> bytes:
    return tagged_frame(vlan, IP(src="10.1.0.1", dst="10.1.0.2", tos=0x28), TCP(sport=7, dport=8), size=size)


def marked(frame: bytes) -> bytes:
    """The frame with ECN set to CE and its IPv4 checksum recomputed by scapy."""
    packet = Ether(frame)
    packet[IP].tos |= 3
    del packet[IP].chksum
    return bytes(packet)


def test_ecn_by_queueing_delay():
    builder = ingress_image([5])
    ecn_program(builder.egress_view(), 5, "M3", 400)
    builder.egress_enable(5, 0)
    model = model_of(builder, credits_unlimited=True)
    frame = ecn_frame(105)
    for delay, expected in ((2, frame), (399, frame), (400, marked(frame)), (100000, marked(frame))):
        result = launch(model, enqueue(model, frame), delay=delay)
        assert result.metadata[2] == delay
        assert result.packet == expected
        assert checksums_hold(result.packet)
        model.transmitted(5, data=expected)

    # The delay must lie between 2 and K - Q - 2
    outcome = enqueue(model, frame)
    with pytest.raises(AssertionError, match="queueing delay"):
        model.launch(5, outcome.buffer.enqueue + 10, delay=9)


def test_ecn_by_buffer_usage():
    """Three 100-byte packets hold one cell each, so the first launch may see 3 and not 4."""
    builder = ingress_image([6])
    ecn_program(builder.egress_view(), 6, "M4", 3)
    builder.egress_enable(6, 0)
    model = model_of(builder, credits_unlimited=True)
    frame = ecn_frame(106)
    outcomes = [enqueue(model, frame) for _ in range(3)]
    last = outcomes[2].buffer.enqueue

    # Issued after the third enqueue, the first packet may see its module at 3 cells
    delay = last + 2 - outcomes[0].buffer.enqueue
    with pytest.raises(AssertionError, match="usage 4"):
        launch(model, outcomes[0], delay=delay, usage=4)
    assert outcomes[0].egress is None
    first = launch(model, outcomes[0], delay=delay, usage=3)
    assert first.metadata[3] == 3 and first.packet == marked(frame)

    # The first one has left and its cells are back
    model.transmitted(6, data=marked(frame))
    second = launch(model, outcomes[1], delay=last + 10 - outcomes[1].buffer.enqueue, usage=2)
    assert second.packet == frame


def test_egress_acl_drop_and_counters():
    """A deny rule on the destination drops as a program drop, counted at index 26, and gives the credit back."""
    builder = ingress_image([7])
    egress = builder.egress_view()
    write_parse_graph(egress, 7, 0, *parse_graph({IPV4: (("W1", 16),)}))
    egress.key_extract(0, 7, 0, w1_sel=1)
    egress.key_mask(0, 7, 0, key_bits(w1=ALL_BITS_32))
    egress.vliw(0, 7, 0, ACTION_DROP, vliw_row({"M1": ("or", M1, imm(c.M1_DROP))}))
    egress.action(0, EGRESS_TERNARY_ROW, ACTION_DROP)
    egress.ternary(0, 0, 7, key_bits(w1=0x0A_00_00_09), key_bits(w1=ALL_BITS_32))
    egress.segment(0, 7, 0, ternary_count=1)
    builder.egress_enable(7, 0)
    model = model_of(builder)
    model.credit(7, 2, 0)

    denied = tagged_frame(107, IP(src="10.0.0.1", dst="10.0.0.9"), UDP(), size=80)
    allowed = tagged_frame(107, IP(src="10.0.0.1", dst="10.0.0.8"), UDP(), size=90)
    first, second = enqueue(model, denied), enqueue(model, allowed)
    result = launch(model, first)
    assert (result.reason, result.packet, result.correction) == (c.DROP_PROGRAM, None, 0)
    assert result.landed_length == 80
    assert model.counters[7][26] == 1 and model.counters[7][3 + c.DROP_PROGRAM] == 0
    # The credit comes back at the landing, K + 61
    assert model.credit_log[7][-1] == (result.launch + 61, 3)
    assert launch(model, second).packet == allowed
    model.transmitted(7, data=allowed)
    assert model.counters[7][c.COUNTER_TX_PACKETS] == 1 and model.counters[7][c.COUNTER_TX_BYTES] == 90
    assert model.pending() == 0


def test_drop_mode_at_the_egress_launch():
    """A packet queued before drop mode on is dropped at its launch as module reloading, counted at 21."""
    builder = ingress_image([8])
    model = model_of(builder)
    model.credit(8, 1, 0)
    frame = tagged_frame(108, IP(), UDP())
    first, second = enqueue(model, frame), enqueue(model, frame)
    model.apply_records([records.Record(c.OP_DROP_ON, module=8)])
    assert enqueue_refused(model, frame) == c.DROP_MODULE_RELOAD

    # Issued before drop mode, so its credit was spent and comes back at landing
    model.launch(8, second.buffer.enqueue + 4, credit_spent=True)
    result = first.egress
    assert (result.treatment, result.reason) == ("dropped", c.DROP_MODULE_RELOAD)
    assert model.counters[8][21] == 1 and model.counters[8][3 + c.DROP_MODULE_RELOAD] == 1
    assert model.credit_log[8][-1] == (result.launch + 61, 2)

    # Issued in drop mode, so no credit was spent and none comes back
    model.launch(8, second.buffer.enqueue + 5)
    assert second.egress.reason == c.DROP_MODULE_RELOAD and not second.egress.credit_spent
    assert model.counters[8][21] == 2 and len(model.credit_log[8]) == 2
    assert model.pending() == 0


def test_credit_spent_predicted_from_drop_mode():
    """The model predicts whether an issue spent a credit, and follows the block's bit where they differ."""
    builder = ingress_image([8])
    model = model_of(builder)
    model.credit(8, 2, 0)
    frame = tagged_frame(108, IP(), UDP())
    first, second = enqueue(model, frame), enqueue(model, frame)
    model.launch(8, first.buffer.enqueue + 4, credit_seen=True)
    assert first.egress.credit_spent

    # In drop mode an issue spends none, so a bit that says otherwise is an error
    model.apply_records([records.Record(c.OP_DROP_ON, module=8)])
    with pytest.raises(AssertionError, match="shows credit_spent 1, the model predicts 0 from drop mode 1"):
        model.launch(8, second.buffer.enqueue + 4, credit_seen=True)
    assert second.egress.credit_spent and model.credit_log[8][-1] == (second.egress.launch + 61, 3)

    # The switch build spends no credit
    switch = model_of(builder, outputs=4)
    outcome = enqueue(switch, frame)
    switch.launch(8, outcome.buffer.enqueue + 4, outcome.port, credit_seen=False)
    assert not outcome.egress.credit_spent


def enqueue_refused(model: BlockModel, frame: bytes):
    return model.receive(frame).reason


def encap_template_packet(remote: int, vni: int, inner: bytes) -> bytes:
    outer = (
        Ether(dst=mac_text(ENCAP_OUTER_MAC), src=mac_text(ENCAP_SOURCE_MAC))
        / IP(src=ip_text(ENCAP_SOURCE_IP), dst=ip_text(remote), ttl=64, flags="DF", id=0)
        / UDP(sport=0xC000, dport=4789, chksum=0)
        / VXLAN(vni=vni, flags=0x08)
    )
    return bytes(outer / inner)


def egress_encap(egress: ImageBuilder, module: int, remote: int, vni: int):
    """A 50-byte VXLAN push on every packet, the remote address and VNI from the action data."""
    write_parse_graph(egress, module, 0, *parse_graph())
    row = vliw_row(
        {
            "W5": ("set", data_slice(0), 0),
            "W6": ("set", data_slice(1), 0),
            "M1": ("or", M1, imm(c.M1_PUSH_EN)),
        }
    )
    match_all(egress, 0, module, row, remote | (vni << 8) << 32)
    egress.segment(0, module, 0, ternary_count=1)
    fields = (("W5", 30), ("W6", 46))
    egress.deparse(module, 0, ENCAP_TEMPLATE, push_len=50, ipv4_offset=14, udp_offset=34, fields=fields)


def test_vxlan_push_at_egress_after_an_ingress_pop():
    builder = ImageBuilder()
    builder.vni_map(0, 0x4321, 9)
    builder.module_enable(9)
    build_image([VxlanDecap(9, 1, [0x4321])], builder)
    egress_encap(builder.egress_view(), 9, 0xC0A80105, 0x777)
    builder.egress_enable(9, 0)
    model = model_of(builder, credits_unlimited=True)
    for size in (60, 200, 300, 1500):
        inner = pad(Ether(dst="02:00:00:00:00:05") / IP(src="1.1.1.1", dst="2.2.2.2") / TCP(dport=80), size)
        outer = Ether() / IP(src="9.9.9.9", dst="8.8.8.8") / UDP(sport=5555, dport=4789, chksum=0) / VXLAN(vni=0x4321)
        outcome = enqueue(model, bytes(outer / inner))
        assert outcome.packet == inner and outcome.header_length == min(size + 50, 256) - 50
        result = launch(model, outcome)
        expected = encap_template_packet(0xC0A80105, 0x777, inner)
        assert result.packet == expected
        assert result.landed_length == size + 50 and result.correction == 50
        assert checksums_hold(result.packet)
        model.transmitted(9, data=expected)
    assert model.counters[9][c.COUNTER_TX_BYTES] == 60 + 200 + 300 + 1500 + 4 * 50


def test_pop_at_egress_after_an_ingress_push():
    """The ingress pushes VXLAN, the egress pops to the inner Ethernet header, and the frame comes back."""
    tunnels = {0x020000000077: (0xC0A80009, 0xABCDE)}
    builder = ImageBuilder()
    builder.vlan_map(110, 10)
    builder.module_enable(10)
    build_image([VxlanEncap(10, 0, tunnels)], builder)
    egress = builder.egress_view()
    write_parse_graph(egress, 10, 0, *parse_graph(vxlan=True))
    match_all(egress, 2, 10, vliw_row({"M1": ("or", M1, imm(c.M1_POP_EN | 4 << c.M1_POP_HDR_SHIFT))}))
    egress.segment(2, 10, 0, ternary_count=1)
    builder.egress_enable(10, 0)
    model = model_of(builder, credits_unlimited=True)
    for size in (60, 206, 207, 256, 1000):
        frame = tagged_frame(110, IP(src="10.1.1.1", dst="10.2.2.2"), TCP(), size=size, dst="02:00:00:00:00:77")
        outcome = enqueue(model, frame)
        assert len(outcome.packet) == size + 50
        result = launch(model, outcome)
        assert result.packet == frame and result.correction == -50
        model.transmitted(10, data=frame)

    # A pop to a header that was not parsed is a program drop
    builder = ImageBuilder()
    match_all(builder.egress_view(), 2, 10, vliw_row({"M1": ("or", M1, imm(c.M1_POP_EN | 6 << c.M1_POP_HDR_SHIFT))}))
    model.apply_records(builder.records)
    result = launch(model, enqueue(model, tagged_frame(110, IP(), TCP(), dst="02:00:00:00:00:77")))
    assert result.reason == c.DROP_PROGRAM and model.counters[10][26] == 1


def test_bridged_word_from_ingress_to_egress():
    """M7 set at ingress is M2 at egress, written into the IPv4 destination."""
    builder = ImageBuilder()
    builder.vlan_map(111, 11)
    builder.module_enable(11)
    write_parse_graph(builder, 11, 0, *parse_graph())
    builder.vliw(0, 11, 0, ACTION_EDIT, vliw_row({"M7": ("set", data_slice(0), 0)}))
    builder.action(0, c.ACTION_TERNARY_FIRST, ACTION_EDIT, 0x0A0B0C0D)
    builder.ternary(0, 0, 11, 0, 0)
    builder.segment(0, 11, 0, ternary_count=1)
    egress = builder.egress_view()
    write_parse_graph(egress, 11, 0, *parse_graph({IPV4: (("W1", 16),)}))
    match_all(egress, 3, 11, vliw_row({"W1": ("set", source("M2"), 0)}))
    egress.segment(3, 11, 0, ternary_count=1)
    builder.egress_enable(11, 0)
    model = model_of(builder, credits_unlimited=True)

    frame = tagged_frame(111, IP(src="10.0.0.1", dst="10.0.0.2"), TCP(sport=1, dport=2), size=120)
    outcome = enqueue(model, frame)
    assert outcome.packet == frame and outcome.bridged == 0x0A0B0C0D
    result = launch(model, outcome)
    assert result.metadata[1] == 0x0A0B0C0D
    expected = Ether(frame)
    expected[IP].dst = "10.11.12.13"
    del expected[IP].chksum
    del expected[TCP].chksum
    assert result.packet == bytes(expected)


def stateful_model(offset: int = 100, word_range: int = 16, initial=((0, 5, 1000),)):
    """Egress stage 1: array 0 adds the stats value, array 1 keeps the maximum, both return the new word."""
    builder = ingress_image([12])
    egress = builder.egress_view()
    write_parse_graph(egress, 12, 0, *stats_parse_graph())
    stateful = (
        {"op": "add", "operand": source("W9"), "dst_en": 1, "dst": 9, "return_new": 1},
        {"op": "max", "operand": source("W9"), "dst_en": 1, "dst": 10, "return_new": 1},
    )
    match_all(egress, 1, 12, vliw_row({}, stateful))
    index_word = word_number("H9")
    egress.segment(
        1,
        12,
        0,
        ternary_count=1,
        sf0_offset=offset,
        sf0_range=word_range,
        sf0_container=index_word,
        sf1_offset=offset,
        sf1_range=word_range,
        sf1_container=index_word,
    )
    for alu, index, value in initial:
        egress.stateful_word(1, alu, offset + index, value, module=12)
    builder.egress_enable(12, 0)
    return model_of(builder, credits_unlimited=True)


def test_egress_stateful_counter_on_consecutive_launches():
    """Three packets on one word launched in consecutive cycles see each other's updates in launch order."""
    model = stateful_model()
    values = (7, 3, 20)
    outcomes = [enqueue(model, stats_frame(112, 1, 5, value)) for value in values]
    first = outcomes[-1].buffer.enqueue + 4
    model.run_launches(Launch(12, first + position) for position in range(3))
    total, largest = 1000, 0
    for value, outcome in zip(values, outcomes):
        total, largest = total + value, max(largest, value)
        assert stats_fields(outcome.egress.packet)[2:] == (total, largest)
        assert checksums_hold(outcome.egress.packet)
    assert model.config.egress.stages[1].stateful[0][105] == 1030
    assert model.config.egress.stages[1].stateful[1][105] == 20
    assert model.config.stages[1].stateful[0] == {}
    assert [(update.old, update.new) for _, update in model.egress_stateful_log][::2] == [
        (1000, 1007),
        (1007, 1010),
        (1010, 1030),
    ]


def test_egress_stateful_index_on_the_segment_limit():
    model = stateful_model(initial=())
    assert stats_fields(launch(model, enqueue(model, stats_frame(112, 1, 15, 4))).packet)[2:] == (4, 4)
    result = launch(model, enqueue(model, stats_frame(112, 1, 16, 4)))
    assert result.reason == c.DROP_STATEFUL_RANGE and model.counters[12][24] == 1

    # Offset plus index must stay below 8,192 even inside the range
    model = stateful_model(offset=8190, initial=())
    assert stats_fields(launch(model, enqueue(model, stats_frame(112, 1, 1, 9))).packet)[2:] == (9, 9)
    assert model.config.egress.stages[1].stateful[0] == {8191: 9}
    assert launch(model, enqueue(model, stats_frame(112, 1, 2, 9))).reason == c.DROP_STATEFUL_RANGE


def test_egress_program_off_beside_one_on():
    builder = ingress_image([13, 14])
    build_image([PassThrough(14, 0, bank=1)], builder)
    egress = builder.egress_view()
    for module in (13, 14):
        write_parse_graph(egress, module, 0, *parse_graph({IPV4: (("H2", 0),)}))
        match_all(egress, 0, module, vliw_row({"H2": ("or", source("H2"), imm(3))}), index=module)
        egress.segment(0, module, 0, ternary_base=module, ternary_count=1)
    builder.egress_enable(13, 0)
    builder.egress_enable(14, 0, enable=False)
    model = model_of(builder, credits_unlimited=True)
    on, off = ecn_frame(113), ecn_frame(114)
    assert launch(model, enqueue(model, on)).packet == marked(on)
    assert launch(model, enqueue(model, off)).packet == off

    # The enable is per bank, and the packet keeps the bank it had at ingress
    builder = ImageBuilder()
    builder.egress_enable(14, 1)
    model.apply_records(builder.records)
    queued = enqueue(model, off)
    model.apply_records([records.Record(c.OP_COMMIT, module=14)])
    assert launch(model, queued).treatment == "passed through"
    result = launch(model, enqueue(model, off))
    assert result.bank == 1 and result.reason == c.DROP_PARSE_ERROR and model.counters[14][22] == 1


def test_egress_partition_violation():
    """Base 255 and 256 buckets reach bucket 256 and up unless a way's low hash byte is zero."""
    builder = ingress_image([15])
    egress = builder.egress_view()
    write_parse_graph(egress, 15, 0, *parse_graph({TCP_STATE: (("H0", 2),)}))
    egress.key_extract(0, 15, 0, h0_sel=0)
    egress.key_mask(0, 15, 0, key_bits(h0=0xFFFF))
    egress.segment(0, 15, 0, exact_base=255, exact_count=256)
    builder.egress_enable(15, 0)
    model = model_of(builder, credits_unlimited=True)
    key = 80 | 15 << c.KEY_BITS
    assert all(h3_hash_bits(way, key) & 0xFF for way in range(2))
    frame = tagged_frame(115, IP(), TCP(dport=80))
    assert launch(model, enqueue(model, frame)).reason == c.DROP_PARTITION
    assert model.counters[15][23] == 1

    # The whole egress table from bucket 0 is in range, and a miss takes the default action
    builder = ImageBuilder()
    builder.egress_view().segment(0, 15, 0, exact_base=0, exact_count=256)
    model.apply_records(builder.records)
    assert launch(model, enqueue(model, frame)).packet == frame


def test_egress_double_bit_error_in_a_vliw_row():
    builder = ingress_image([16])
    egress = builder.egress_view()
    write_parse_graph(egress, 16, 0, *parse_graph())
    egress.segment(1, 16, 0, default_action=3)
    builder.egress_enable(16, 0)
    model = model_of(builder, credits_unlimited=True)
    model.arm_injection(c.RES_VLIW, 1, double=True, egress=True)
    row = ImageBuilder()
    row.egress_view().vliw(1, 16, 0, 3, 0)
    model.apply_records(row.records)
    frame = tagged_frame(116, IP(), UDP())
    assert launch(model, enqueue(model, frame)).reason == c.DROP_ECC
    assert model.counters[16][25] == 1
    # RAM 0xC0 + 8 * stage + 6, row (module * 2 + bank) * 16 + action
    assert model.ecc_log == (0xC0 + 8 + 6, (16 * 2) * 16 + 3, 16)


@pytest.mark.parametrize("size", [257, 300, 511, 1000, 1500])
def test_window_length_through_a_pass_through_egress_program(size):
    """Ingress pops and pushes move the header end off byte 256, every byte must still arrive."""
    tunnels = {0x020000000077: (0xC0A80009, 0xABCDE)}
    builder = ImageBuilder()
    builder.vni_map(0, 0x4321, 17)
    builder.vlan_map(118, 18)
    for module in (17, 18):
        builder.module_enable(module)
    build_image([VxlanDecap(17, 1, [0x4321]), VxlanEncap(18, 0, tunnels)], builder)
    egress = builder.egress_view()
    for module in (17, 18):
        write_parse_graph(egress, module, 0, *parse_graph())
        builder.egress_enable(module, 0)
    model = model_of(builder, credits_unlimited=True)

    # Pop at ingress: header of 256 - 50 bytes, then the payload
    inner = pad(Ether(dst="02:00:00:00:00:05") / IP(src="1.1.1.1", dst="2.2.2.2") / TCP(dport=80), size - 50)
    outer = Ether() / IP(src="9.9.9.9", dst="8.8.8.8") / UDP(sport=5555, dport=4789, chksum=0) / VXLAN(vni=0x4321)
    outcome = enqueue(model, bytes(outer / inner))
    assert outcome.header_length == 206
    result = launch(model, outcome)
    assert result.window_length == 206 and result.packet == inner

    # Push at ingress: header of 306 bytes, the last 50 in header cell 1
    frame = tagged_frame(118, IP(src="10.1.1.1", dst="10.2.2.2"), TCP(), size=size, dst="02:00:00:00:00:77")
    outcome = enqueue(model, frame)
    assert outcome.header_length == 306
    result = launch(model, outcome)
    expected = encap_template_packet(0xC0A80009, 0xABCDE, frame)
    assert result.window_length == 256 and result.packet == expected
    assert result.landed_length == size + 50 and result.correction == 0


def test_dwrr_deficit_correction_at_landing():
    """Worked by hand from doc/egress_pipeline.rst "Scheduler and issue"."""
    scheduler = EgressScheduler(use_credits=False)
    scheduler.quantum[1] = 1000
    scheduler.quantum[2] = 1000
    for _ in range(3):
        scheduler.enqueue(1, 600)
        scheduler.enqueue(2, 600)
    # Module 1 becomes current with 1000, sends 600 and keeps 400
    assert scheduler.decide()[0] == 1 and scheduler.deficit[1] == 400
    # A push of 64 bytes lands: 400 - 64
    scheduler.land(1, 64)
    assert scheduler.deficit[1] == 336
    # 336 is short of 600, so module 2 takes over with 1000 and sends
    assert scheduler.decide()[0] == 2 and scheduler.deficit[2] == 400
    # A pop of 255 bytes lands: 400 + 255 pays for the next packet in this turn
    scheduler.land(2, -255)
    assert scheduler.decide()[0] == 2 and scheduler.deficit[2] == 55
    # Module 1 again: 336 + 1000 - 600
    assert scheduler.decide()[0] == 1 and scheduler.deficit[1] == 736
    assert scheduler.decide()[0] == 1 and scheduler.deficit[1] == 136

    # A queue that runs empty with a debt keeps it, a positive deficit is cleared
    scheduler.land(1, 200)
    assert scheduler.deficit[1] == -64
    assert scheduler.decide()[0] == 2 and scheduler.deficit[2] == 455
    assert scheduler.decide() is None
    assert scheduler.deficit[2] == 0
    assert scheduler.deficit[1] == -64
    # Back with a packet, module 1 starts its turn from -64 + 1000
    scheduler.enqueue(1, 600)
    assert scheduler.decide()[0] == 1 and scheduler.deficit[1] == 336


def test_drop_mode_queue_needs_no_credit():
    scheduler = EgressScheduler()
    scheduler.enqueue(3, 60)
    assert scheduler.decide() is None
    scheduler.drop_mode[3] = True
    assert scheduler.decide()[0] == 3 and scheduler.credits[3] == 0


def test_counted_commit_done():
    """D = max(F + 105, X + 2), with X the landing K + 61 of the last old-bank packet."""
    builder = ingress_image([19])
    model = model_of(builder, credits_unlimited=True)
    frame = tagged_frame(119, IP(), UDP())
    first, second = enqueue(model, frame), enqueue(model, frame)
    model.apply_records([records.Record(c.OP_COMMIT, module=19)])
    flip = second.ingress_launch + 10
    build_image([PassThrough(19, 0, bank=1)], model_builder := ImageBuilder())
    model.apply_records(model_builder.records)
    third = enqueue(model, frame)
    assert (first.bank, second.bank, third.bank) == (0, 0, 1)

    # Not decided while an old-bank packet waits in its queue
    assert model.commit_done(19, flip) is None
    model.launch(19, first.buffer.enqueue + 4)
    assert model.commit_done(19, flip) is None
    launch_cycle = third.buffer.enqueue + 50
    model.launch(19, launch_cycle)
    assert model.commit_done(19, flip) == max(flip + 105, launch_cycle + 61 + 2)
    assert model.commit_done(19, launch_cycle + 1000) == launch_cycle + 1000 + 105
    assert model.egress_bank_counts(19, launch_cycle + 60) == [1, 1]
    assert model.egress_bank_counts(19, launch_cycle + 61) == [0, 1]

    # A packet dropped in the ingress pipeline leaves the count at its release request, L + 98
    model.apply_records([records.Record(c.OP_DROP_ON, module=19)])
    assert model.counts_zero(19) is None
    model.launch(19, launch_cycle + 1)
    assert third.egress.reason == c.DROP_MODULE_RELOAD
    assert model.counts_zero(19) == launch_cycle + 1 + 61 + 2


def test_bank_hold_limit():
    """Commit done in w + LIMIT releases the held record, in w + LIMIT + 1 it comes too late."""
    assert held_record(1000, 1000 + 4095) == ("issued", 1000 + 4096)
    assert held_record(1000, 1000 + 4096) == ("issued", 1000 + 4097)
    assert held_record(1000, 1000 + 4097) == ("refused", 1000 + 4096)
    assert held_record(1000, 500) == ("issued", 1000)
    assert held_record(1000, None, limit=10) == ("refused", 1010)
    assert held_record(1000, 1010, limit=10) == ("issued", 1011)
    assert held_record(1000, 1011, limit=10) == ("refused", 1010)


def test_metadata_words_at_egress():
    """M0 holds the enqueued length and the module, and an ALU for M3 or M4 writes nothing."""
    builder = ingress_image([20])
    egress = builder.egress_view()
    write_parse_graph(egress, 20, 0, *parse_graph({IPV4: (("W0", 12), ("W1", 16))}))
    match_all(egress, 0, 20, vliw_row({"M3": ("set", imm(1), 0), "M4": ("set", imm(1), 0), "M5": ("set", imm(9), 0)}))
    egress.segment(0, 20, 0, ternary_count=1)
    readers = {"W0": ("add", source("M4"), source("M0")), "W1": ("add", source("M3"), source("M5"))}
    match_all(egress, 1, 20, vliw_row(readers))
    egress.segment(1, 20, 0, ternary_count=1)
    builder.egress_enable(20, 0)
    model = model_of(builder, credits_unlimited=True)
    frame = tagged_frame(120, IP(src="10.0.0.1", dst="10.0.0.2"), UDP(sport=3, dport=4), size=80)
    result = launch(model, enqueue(model, frame), delay=1000, usage=1)
    expected = Ether(frame)
    # M0 is 80 bytes, output 0 and module 20 in bits 29:24, plus a usage of 1
    expected[IP].src = "20.0.0.81"
    expected[IP].dst = ip_text(1000 + 9)
    del expected[IP].chksum
    del expected[UDP].chksum
    assert result.packet == bytes(expected)


def test_ingress_pipeline_drop_leaves_the_count_at_its_release():
    """A packet dropped in the ingress pipeline falls at L + 98, so commit done is max(F + 105, L + 100)."""
    builder = ImageBuilder()
    builder.vlan_map(121, 21)
    builder.module_enable(21)
    write_parse_graph(builder, 21, 0, *parse_graph())
    builder.segment(0, 21, 0, default_action=ACTION_DROP)
    builder.vliw(0, 21, 0, ACTION_DROP, vliw_row({"M1": ("or", M1, imm(c.M1_DROP))}))
    model = model_of(builder, credits_unlimited=True)
    outcome = model.receive(tagged_frame(121, IP(), UDP()), beats=[1000])
    assert outcome.reason == c.DROP_PROGRAM
    model.apply_records([records.Record(c.OP_COMMIT, module=21)])
    # Launched at ingress in 1005, released in 1103, seen as zero from 1105
    assert model.commit_done(21, 990) == 1105
    assert model.commit_done(21, 1001) == 1106
    assert model.counts_zero(21) == 1105


def test_switch_output_port_in_egress_metadata():
    """On the switch build M0 carries the output that the ingress program chose, and launches are per output."""
    macs = {0x020000000031: 2, 0x020000000032: 3}
    builder = ImageBuilder()
    builder.vlan_map(122, 22)
    builder.module_enable(22)
    build_image([L2Forward(22, 0, macs)], builder)
    egress = builder.egress_view()
    write_parse_graph(egress, 22, 0, *parse_graph({IPV4: (("W0", 12),)}))
    match_all(egress, 0, 22, vliw_row({"W0": ("set", source("M0"), 0)}))
    egress.segment(0, 22, 0, ternary_count=1)
    builder.egress_enable(22, 0)
    model = model_of(builder, outputs=4)
    to_two = tagged_frame(122, IP(src="10.0.0.1", dst="10.0.0.2"), UDP(), size=70, dst="02:00:00:00:00:31")
    to_three = tagged_frame(122, IP(src="10.0.0.1", dst="10.0.0.2"), UDP(), size=64, dst="02:00:00:00:00:32")
    first, second = enqueue(model, to_two), enqueue(model, to_three)
    assert (first.port, second.port) == (2, 3)
    with pytest.raises(AssertionError, match="output 1"):
        model.launch(22, second.buffer.enqueue + 4, output=1)

    # The packet to output 3 is launched first, which the order between outputs allows
    model.launch(22, second.buffer.enqueue + 4, output=3)
    model.launch(22, second.buffer.enqueue + 5, output=2)
    for outcome, frame, source_address in ((first, to_two, "22.2.0.70"), (second, to_three, "22.3.0.64")):
        expected = Ether(frame)
        expected[IP].src = source_address
        del expected[IP].chksum
        del expected[UDP].chksum
        assert outcome.egress.packet == bytes(expected)


def test_launches_with_every_enable_clear_change_nothing():
    """The tenant image through launches and without them: the same bytes, drops and release 1.0 counters."""
    tenants = tenant_set(1)
    generator = random.Random(5)
    frames = [frame_for(tenant, generator, random_size(generator)) for tenant in generator.choices(tenants, k=400)]
    runs = []
    for launched in (False, True):
        model = BlockModel(credits_unlimited=True)
        model.load_image(TENANT_IMAGE)
        sent = []
        for frame in frames:
            outcome = model.receive(frame)
            if outcome.reason is None and launched:
                model.launch(outcome.module, model.clock + 200)
                assert outcome.egress.treatment == "passed through"
            if outcome.reason is None:
                sent.append(model.transmitted(outcome.module).sent)
        runs.append((sent, [row[: c.N_COUNTERS] for row in model.counters], model.stateful_log))
        print(f"launched {launched}: {len(sent)} packets left")
    assert runs[0] == runs[1]
    assert all(row[c.N_COUNTERS :] == [0] * 6 for row in model.counters)


def test_egress_exact_match_placed_in_software():
    """Entries placed by the cuckoo placer in an egress partition, found by their MAC, missed otherwise."""
    allocator = StageAllocator(c.EGRESS_SIZES)
    partition = allocator.allocate(buckets=8, stash=2)
    assert (partition.exact_base, partition.exact_count) == (0, 8)
    table = ExactTable(3, pipe=EGRESS)
    macs = [0x020000000100 + index for index in range(40)]
    for mac in macs:
        table.place(ExactEntry(23, key_bits(h0=mac >> 32, w0=mac & ALL_BITS_32), ACTION_EDIT), partition)

    builder = ingress_image([23])
    egress = builder.egress_view()
    write_parse_graph(egress, 23, 0, *parse_graph({ETH_STATE: (("H0", 0), ("W0", 2)), IPV4: (("H2", 0),)}))
    egress.key_extract(3, 23, 0, h0_sel=0, w0_sel=0)
    egress.key_mask(3, 23, 0, key_bits(h0=0xFFFF, w0=ALL_BITS_32))
    egress.vliw(3, 23, 0, ACTION_EDIT, vliw_row({"H2": ("or", source("H2"), imm(3))}))
    egress.segment(3, 23, 0, exact_base=0, exact_count=8, stash_base=0, stash_count=2)
    table.emit(egress)
    # Slot rows are way * 1,024 + bucket * 4 + slot with buckets 0 to 7, stash rows 2,048 and 2,049
    rows = [record.index for record in builder.records if record.egress and record.resource == c.RES_ACTION]
    assert len(rows) == 40 and all(row % 1024 < 32 if row < 2048 else row in (2048, 2049) for row in rows)
    builder.egress_enable(23, 0)
    model = model_of(builder, credits_unlimited=True)
    for mac in macs[:10] + [0x020000000999]:
        frame = tagged_frame(123, IP(src="10.0.0.1", dst="10.0.0.2", tos=0x28), TCP(), size=100, dst=mac_text(mac))
        expected = frame if mac == 0x020000000999 else marked(frame)
        assert launch(model, enqueue(model, frame)).packet == expected


def test_old_bank_write_refused_past_the_hold_limit():
    """A write to the old bank waits for commit done, and is refused with cause 12 when that comes too late."""
    builder = ingress_image([24])
    model = model_of(builder, credits_unlimited=True)
    queued = enqueue(model, tagged_frame(124, IP(), UDP()))
    model.apply_records([records.Record(c.OP_COMMIT, module=24)])
    flip = queued.ingress_launch + 20
    model.launch(24, queued.buffer.enqueue + 500)
    done = model.commit_done(24, flip)
    assert done == queued.buffer.enqueue + 500 + 61 + 2

    # The write waits from the flip, and BANK_HOLD_LIMIT is set to 200
    model.bank_hold_limit = 200
    late = ImageBuilder().egress_view()
    late.segment(0, 24, 0, default_action=5)
    assert done - flip >= 200
    assert model.apply_held(late.records[0], flip, done) == ("refused", flip + 200)
    assert model.mgmt_errors[-1].cause == records.CAUSE_BANK_BUSY
    assert model.mgmt_errors[-1].logged_word == late.records[0].header()
    assert model.config.egress.stages[0].segment == {}

    # With the reset limit of 4,096 it is issued in the cycle after commit done
    model.bank_hold_limit = c.BANK_HOLD_LIMIT_RESET
    assert model.apply_held(late.records[0], flip, done) == ("issued", done + 1)
    assert model.config.egress.stages[0].segment[(24, 0)] == late.records[0].row()


def test_window_picks_the_launched_packet_among_open_admissions():
    """As in test_open_admission_follows_the_block, with the launches showing that the third frame was refused."""
    builder = ImageBuilder()
    builder.vlan_map(100, 0)
    builder.module_enable(0)
    write_parse_graph(builder, 0, 0, *parse_graph())
    builder.buffer_quota(0, 2, 7)
    model = model_of(builder)
    frames = [tagged_frame(100, IP(id=number)) for number in range(4)]
    first, second = (model.receive(frame, beats=[cycle]) for frame, cycle in zip(frames, (100, 110)))
    model.credit(0, 10, 150)
    third = model.receive(frames[2], beats=[250])
    fourth = model.receive(frames[3], beats=[260])
    assert third.undecided and fourth.undecided

    # Launches of the first two, then one whose window is the fourth frame
    model.launch(0, 300)
    model.launch(0, 310)
    assert model.launch(0, 400, window=frames[3].ljust(256, b"\0")) is fourth
    assert third.reason == c.DROP_BUFFER_QUOTA and third.egress is None
    assert fourth.egress.packet == frames[3] and not fourth.undecided
    assert model.counters[0][3 + c.DROP_BUFFER_QUOTA] == 1
    for frame in (frames[0], frames[1], frames[3]):
        model.transmitted(0, 450, data=frame)
    assert model.counters[0][c.COUNTER_TX_PACKETS] == 3 and model.pending() == 0


SMALL_EGRESS = """
from scapy.layers.inet import IP, UDP
from scapy.layers.l2 import Dot1Q, Ether
from dv.model.image import ImageBuilder
from dv.model.mns_model import BlockModel, constants as c, layouts as lay
from dv.model.programs import PassThrough, build_image, parse_graph, write_parse_graph
from dv.model.traffic import pad

# Egress sizes are the smaller of their own and the reduced ingress sizes
sizes = c.EGRESS_SIZES
assert (sizes.exact_buckets, sizes.exact_slots, sizes.stash_entries, sizes.ternary_entries) == (256, 2, 2, 4)
assert (sizes.stateful_words, sizes.action_rows, lay.EGRESS_SEGMENT.width) == (1024, 1030, 83)
assert c.EGRESS_RESOURCE_DEPTH[c.RES_PARSE_STATE] == 2 and c.EGRESS_RESOURCE_DEPTH[c.RES_STATEFUL] == 16384

# A pass-through egress program on the reduced vector, which has no M2 to M4
builder = ImageBuilder()
builder.vlan_map(101, 1)
builder.module_enable(1)
build_image([PassThrough(1, 0)], builder)
write_parse_graph(builder.egress_view(), 1, 0, *parse_graph())
builder.egress_enable(1, 0)
model = BlockModel(credits_unlimited=True)
model.apply_records(builder.records)
assert not model.mgmt_errors
frame = pad(Ether() / Dot1Q(vlan=101) / IP() / UDP(), 300)
outcome = model.receive(frame)
model.launch(1, outcome.buffer.enqueue + 4)
assert outcome.egress.treatment == "processed" and outcome.egress.packet == frame
print("reduced-size egress pass", outcome.egress.trace[0])
"""


def test_small_egress_sizes_and_pass():
    """Egress sizes and the segment width at MNS_LAYOUT_SMALL=1, and one packet through an egress program."""
    run_small(SMALL_EGRESS)


def test_usage_behind_the_fold_follows_the_history():
    """M4 bounds tallied behind the fold from each module's folded history equal those of a buffer model that never folds."""
    builder = ingress_image([3, 4])
    folding, whole = model_of(builder), model_of(builder)
    whole.buffer.settle = lambda cycle: None
    generator = random.Random(41)
    cycle, credits, sent = 100, {3: 0, 4: 0}, {3: 0, 4: 0}
    compared, behind = 0, 0
    for _ in range(90):
        module = generator.choice((3, 4))
        size = generator.choice((60, 200, 300, 700, 1500))
        frame = tagged_frame(100 + module, IP(), UDP(), size=size)
        beats = list(range(cycle, cycle + -(-size // c.WORD_BYTES)))
        cycle = beats[-1] + generator.randrange(1, 40)
        for model in (folding, whole):
            assert model.receive(frame, beats=beats).reason is None

        # Credits now and then, and each module's oldest packet sent once its credit is there
        if generator.random() < 0.6:
            credited = generator.choice((3, 4))
            credits[credited] += 1
            for model in (folding, whole):
                model.credit(credited, 1, cycle)
        for host in (3, 4):
            queue = folding.expected[host]
            if queue and sent[host] < credits[host] and queue[0].buffer.enqueue + 30 < cycle:
                sent[host] += 1
                for model in (folding, whole):
                    model.transmitted(host, cycle)

        # Every issue cycle of the last 400 that the history reaches
        for host in (3, 4):
            for issue in range(cycle - 400, cycle - 4, 11):
                if folding.usage_tallied(host, issue):
                    compared += 1
                    behind += issue - 1.5 < folding.buffer.horizon
                    assert folding.usage_bounds(host, issue) == whole.usage_bounds(host, issue), (host, issue)
    print(f"{compared} bounds compared, {behind} of them behind the fold, {sent} packets sent")
    assert behind > 1000 and min(sent.values()) > 15


def test_usage_check_after_later_frames():
    """A launch long after its issue, behind frames that ended later, is checked against the static quota."""
    builder = ingress_image([25])
    builder.buffer_quota(25, 40)
    model = model_of(builder, credits_unlimited=True)
    frame = tagged_frame(125, IP(), UDP())
    first = enqueue(model, frame)
    later = [enqueue(model, frame) for _ in range(3)]
    issue = first.buffer.enqueue + 2
    assert later[-1].ingress_launch > issue
    with pytest.raises(AssertionError, match="usage 41, outside 0 to 40"):
        model.launch(25, later[-1].buffer.enqueue + 10, delay=2, usage=41)
    model.launch(25, later[-1].buffer.enqueue + 10, delay=2, usage=40)
    assert first.egress.metadata[3] == 40
