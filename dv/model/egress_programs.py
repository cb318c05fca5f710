"""Egress programs of the top-level tests"""

from dv.model.image import ImageBuilder, data_slice, imm, key_bits, source, vliw_row, word_number
from dv.model.mns_model import constants as c
from dv.model.programs import (
    ENCAP_TEMPLATE,
    IPV4,
    M1_OPERAND,
    VXLAN_HEADER_STEP,
    parse_graph,
    stats_parse_graph,
    write_parse_graph,
)

ACTION_EDIT = 2
ACTION_DROP = 1
ALL_BITS_32 = 0xFFFFFFFF
ECN_CE = 3
# Predicate operation "a >= b" of the key extractor, doc/rows/stage.rst
PREDICATE_AT_LEAST = 4
STATS_RESULTS = (9, 10)


def ternary_row(entry: int) -> int:
    """Action row of an egress ternary entry, after the exact slots and the stash."""
    return c.EGRESS_SIZES.action_ternary_first + entry


def match_all(egress: ImageBuilder, stage: int, module: int, entry: int, row: int, data: int = 0, bank: int = 0, **segment):
    """One ternary entry that every packet of the module hits, its action row, VLIW row and segment."""
    egress.vliw(stage, module, bank, ACTION_EDIT, row)
    egress.action(stage, ternary_row(entry), ACTION_EDIT, data)
    egress.ternary(stage, entry, module, 0, 0)
    egress.segment(stage, module, bank, ternary_base=entry, ternary_count=1, **segment)


def address_value(text: str) -> int:
    return int.from_bytes(bytes(int(part) for part in text.split(".")), "big")


def acl(egress: ImageBuilder, module: int, entry: int, denied: str, stage: int = 0, bank: int = 0):
    """Drop every IPv4 packet to the denied address as a program drop."""
    write_parse_graph(egress, module, bank, *parse_graph({IPV4: (("W1", 16),)}))
    egress.key_extract(stage, module, bank, w1_sel=1)
    egress.key_mask(stage, module, bank, key_bits(w1=ALL_BITS_32))
    egress.vliw(stage, module, bank, ACTION_DROP, vliw_row({"M1": ("or", M1_OPERAND, imm(c.M1_DROP))}))
    egress.action(stage, ternary_row(entry), ACTION_DROP)
    egress.ternary(stage, entry, module, key_bits(w1=address_value(denied)), key_bits(w1=ALL_BITS_32))
    egress.segment(stage, module, bank, ternary_base=entry, ternary_count=1)


def ecn_mark(egress: ImageBuilder, module: int, entry: int, word: str, threshold: int, stage: int = 0, bank: int = 0):
    """Set both ECN bits when the metadata word is at or above the threshold."""
    write_parse_graph(egress, module, bank, *parse_graph({IPV4: (("H2", 0),)}))
    egress.key_extract(
        stage, module, bank, pred_op=PREDICATE_AT_LEAST, pred_a=word_number(word), pred_b_const=1, pred_const=threshold
    )
    egress.key_mask(stage, module, bank, key_bits(predicate=1))
    egress.vliw(stage, module, bank, ACTION_EDIT, vliw_row({"H2": ("or", source("H2"), imm(ECN_CE))}))
    egress.action(stage, ternary_row(entry), ACTION_EDIT)
    egress.ternary(stage, entry, module, key_bits(predicate=1), key_bits(predicate=1))
    egress.segment(stage, module, bank, ternary_base=entry, ternary_count=1)


def mark_all(egress: ImageBuilder, module: int, entry: int, stage: int = 0, bank: int = 0):
    """Set both ECN bits of every IPv4 packet."""
    write_parse_graph(egress, module, bank, *parse_graph({IPV4: (("H2", 0),)}))
    match_all(egress, stage, module, entry, vliw_row({"H2": ("or", source("H2"), imm(ECN_CE))}), bank=bank)


def vxlan_push(egress: ImageBuilder, module: int, entry: int, remote: int, vni: int, stage: int = 0, bank: int = 0):
    """A 50-byte VXLAN push on every packet, the remote address and VNI from the action data."""
    write_parse_graph(egress, module, bank, *parse_graph())
    row = vliw_row(
        {
            "W5": ("set", data_slice(0), 0),
            "W6": ("set", data_slice(1), 0),
            "M1": ("or", M1_OPERAND, imm(c.M1_PUSH_EN)),
        }
    )
    match_all(egress, stage, module, entry, row, remote | (vni << 8) << 32, bank=bank)
    fields = (("W5", 30), ("W6", 46))
    egress.deparse(module, bank, ENCAP_TEMPLATE, push_len=len(ENCAP_TEMPLATE), ipv4_offset=14, udp_offset=34, fields=fields)


def vxlan_pop(egress: ImageBuilder, module: int, entry: int, stage: int = 2, bank: int = 0):
    """A pop to the inner Ethernet header of every VXLAN packet. Other packets are program drops."""
    write_parse_graph(egress, module, bank, *parse_graph(vxlan=True))
    pop = c.M1_POP_EN | VXLAN_HEADER_STEP << c.M1_POP_HDR_SHIFT
    match_all(egress, stage, module, entry, vliw_row({"M1": ("or", M1_OPERAND, imm(pop))}), bank=bank)


def bridged_source(builder: ImageBuilder, module: int, entry: int, value: int, stage: int = 0, bank: int = 0):
    """Ingress: set M7, the bridged word, from the action data of one ternary entry."""
    write_parse_graph(builder, module, bank, *parse_graph())
    builder.vliw(stage, module, bank, ACTION_EDIT, vliw_row({"M7": ("set", data_slice(0), 0)}))
    builder.action(stage, c.ACTION_TERNARY_FIRST + entry, ACTION_EDIT, value)
    builder.ternary(stage, entry, module, 0, 0)
    builder.segment(stage, module, bank, ternary_base=entry, ternary_count=1)


def bridged_destination(egress: ImageBuilder, module: int, entry: int, stage: int = 3, bank: int = 0):
    """Egress: write M2, the bridged word, into the IPv4 destination."""
    write_parse_graph(egress, module, bank, *parse_graph({IPV4: (("W1", 16),)}))
    match_all(egress, stage, module, entry, vliw_row({"W1": ("set", source("M2"), 0)}), bank=bank)


def stats_counter(
    egress: ImageBuilder, module: int, entry: int, offset: int, words: int, stage: int = 1, bank: int = 0, initial=()
):
    """Array 0 adds the stats value and array 1 keeps its maximum, both indexed by the stats index.

    Both return the new word into the stats header's result fields. initial
    holds (array, index, value) words, written through egress maintenance
    slots.
    """
    write_parse_graph(egress, module, bank, *stats_parse_graph())
    stateful = (
        {"op": "add", "operand": source("W9"), "dst_en": 1, "dst": STATS_RESULTS[0], "return_new": 1},
        {"op": "max", "operand": source("W9"), "dst_en": 1, "dst": STATS_RESULTS[1], "return_new": 1},
    )
    index_word = word_number("H9")
    match_all(
        egress,
        stage,
        module,
        entry,
        vliw_row({}, stateful),
        bank=bank,
        sf0_offset=offset,
        sf0_range=words,
        sf0_container=index_word,
        sf1_offset=offset,
        sf1_range=words,
        sf1_container=index_word,
    )
    for array, index, value in initial:
        egress.stateful_word(stage, array, offset + index, value, module=module, bank=bank)


def stats_output(builder: ImageBuilder, module: int, first_entry: int, outputs: int, stage: int = 0, bank: int = 0):
    """Ingress: send a stats frame with command k to output k % outputs, so that one module uses every output."""
    write_parse_graph(builder, module, bank, *stats_parse_graph())
    builder.key_extract(stage, module, bank, h0_sel=8)
    builder.key_mask(stage, module, bank, key_bits(h0=0xFFFF))
    builder.vliw(stage, module, bank, ACTION_EDIT, vliw_row({"M1": ("or", M1_OPERAND, data_slice(0))}))
    for command in range(outputs):
        entry = first_entry + command
        port = command << c.M1_EGRESS_PORT_SHIFT
        builder.action(stage, c.ACTION_TERNARY_FIRST + entry, ACTION_EDIT, port)
        builder.ternary(stage, entry, module, key_bits(h0=command), key_bits(h0=0xFFFF))
    builder.segment(stage, module, bank, ternary_base=first_entry, ternary_count=outputs)


def pass_through(egress: ImageBuilder, module: int, bank: int = 0):
    """An egress program that parses and changes no byte."""
    write_parse_graph(egress, module, bank, *parse_graph())


def mark_every_module(builder: ImageBuilder, modules=range(c.N_MODULES), bank: int = 0) -> ImageBuilder:
    """ECN marking at egress for each module, in egress stage module % 4 and ternary entry module, enabled in bank."""
    egress = builder.egress_view()
    for module in modules:
        mark_all(egress, module, module, stage=module % c.N_EGRESS_STAGES, bank=bank)
        builder.egress_enable(module, bank)
    return builder
