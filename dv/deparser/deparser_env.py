"""Deparser testbench: packet items, header cache model, driver and checker."""

import collections
import random

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge
from scapy.layers.inet import IP, TCP, UDP
from scapy.layers.inet6 import IPv6
from scapy.layers.l2 import Ether
from scapy.packet import NoPayload, Padding, Raw

from dv.common.tb import parameter, reset, start_clock
from dv.deparser.deparser_model import DROP_EV, Header, Packet, Program, deparse
from dv.parser import mns_types as t

LATENCY = 7
RES_DEPARSE = 0x30
HEADER_MAX_BYTES = 320
PROGRAM_ROWS = 66


def parsed_headers(packet, limit=t.N_PARSE_STEPS):
    """Header list of a scapy packet, one parse step per layer, payload excluded."""
    headers = []
    offset = 0
    layer = packet
    while not isinstance(layer, (NoPayload, Raw, Padding)) and len(headers) < limit:
        length = len(layer) - len(layer.payload)
        if isinstance(layer, IP):
            kind = t.HDR_IPV4
        elif isinstance(layer, IPv6):
            kind = t.HDR_IPV6
        elif isinstance(layer, TCP):
            kind = t.HDR_TCP
        elif isinstance(layer, UDP):
            kind = t.HDR_UDP
        else:
            kind = t.HDR_OTHER
        headers.append(Header(offset, length, kind))
        offset += length
        layer = layer.payload
    return headers


def frame_bytes(packet, pad_to=60):
    return bytes(packet).ljust(pad_to, b"\0")


def make_packet(frame, headers, extract=None, actions=None, m1=0, **kwargs):
    """A packet whose containers were loaded from the frame at the given offsets.

    extract maps container -> offset, actions maps container -> new value. A
    container in actions but not in extract is written without being
    extracted, and its recorded offset stays zero.
    """
    extract = dict(extract or {})
    actions = dict(actions or {})
    values = {}
    for container, offset in extract.items():
        width = t.container_bytes(container)
        values[container] = int.from_bytes(frame[offset : offset + width].ljust(width, b"\0"), "big")
    values.update(actions)
    return Packet(
        frame=bytes(frame),
        headers=list(headers),
        offsets=extract,
        values=values,
        extracted=set(extract),
        written=set(actions),
        m1=m1,
        **kwargs,
    )


def read_container(frame, offset, container):
    width = t.container_bytes(container)
    return int.from_bytes(frame[offset : offset + width], "big")


class DeparserEnv:
    """Drives one item per cycle and checks every header against the model."""

    def __init__(self, dut, n_outputs):
        self.dut = dut
        self.log = dut._log
        self.n_outputs = n_outputs
        self.egress = bool(parameter("EGRESS", 0))
        self.rng = random.Random(31 + self.egress)
        self.cycle = 0
        self.items = collections.deque()
        self.ahead = collections.deque([None] * t.T_AHEAD_STAGE)
        self.cache = {}
        self.hc_pending = None
        self.expected = {}
        self.programs = {}
        self.double_rows = set()
        self.checked = 0
        self.released = 0
        self.results = []
        self.errors = []
        self.ecc_events = []
        self.in_reset = False
        self.loop = None

    async def start(self):
        dut = self.dut
        start_clock(dut.i_clk)
        self._idle_inputs()
        await reset(dut.i_clk, dut.i_rst_n)
        self.loop = cocotb.start_soon(self._run())
        await self.wait_init()

    def _idle_inputs(self):
        dut = self.dut
        dut.i_ahead.value = 0
        dut.i_hv.value = 0
        dut.i_side.value = 0
        dut.i_cfg.value = 0
        dut.i_scrub.value = 0
        dut.i_hc_window.value = 0
        dut.i_hc_window_len.value = 0
        dut.i_hc_record.value = 0

    async def wait_init(self, limit=200):
        for _ in range(limit):
            await FallingEdge(self.dut.i_clk)
            if int(self.dut.o_init_done.value):
                self.log.info("init sweep done at cycle %d", self.cycle)
                return
        raise AssertionError("o_init_done did not rise")

    async def write_program(self, module, bank, program, inject_single=False, inject_double=False, egress=None):
        """Write one program row. egress is the record's egress bit, the
        unit's own mode unless given. A record of the other pipeline is
        sent but changes nothing in the expected programs."""
        egress = self.egress if egress is None else bool(egress)
        await FallingEdge(self.dut.i_clk)
        self.dut.i_cfg.value = t.CFG.pack(
            egress=int(egress),
            valid=1,
            res=RES_DEPARSE,
            module_id=module,
            bank=bank,
            index=0,
            inject_single=int(inject_single),
            inject_double=int(inject_double),
            data=program.pack(),
        )
        await FallingEdge(self.dut.i_clk)
        self.dut.i_cfg.value = 0
        if egress == self.egress:
            self.programs[(module, bank)] = program
            if inject_double:
                self.double_rows.add((module, bank))
            else:
                self.double_rows.discard((module, bank))
        for _ in range(3):
            await FallingEdge(self.dut.i_clk)

    def program(self, module, bank):
        return self.programs.get((module, bank), Program())

    def send(self, item):
        """Queue a Packet, None for an idle cycle, or 'maint' for a maintenance slot."""
        self.items.append(item)

    async def wait_sent(self):
        while self.items or self.ahead_pending():
            await FallingEdge(self.dut.i_clk)

    async def drain(self, extra=LATENCY + 4):
        while self.items or self.ahead_pending():
            await FallingEdge(self.dut.i_clk)
        for _ in range(extra):
            await FallingEdge(self.dut.i_clk)
        if self.expected:
            cycles = sorted(self.expected)
            raise AssertionError(f"headers expected at cycles {cycles[:8]} never came")
        if self.errors:
            raise AssertionError("\n".join(self.errors[:10]))

    def ahead_pending(self):
        return any(entry is not None for entry in self.ahead)

    def flush(self):
        self.items.clear()
        self.ahead = collections.deque([None] * t.T_AHEAD_STAGE)
        self.expected.clear()
        self.hc_pending = None

    async def _run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.i_clk)
            # The read port is combinational from the sideband driven last cycle
            request = None
            if int(dut.o_hc_rd_en.value):
                request = int(dut.o_hc_rd_slot.value)
            await FallingEdge(dut.i_clk)
            self.cycle += 1
            self._check_outputs()
            if request is not None and request in self.cache:
                window, window_len, record = self.cache.pop(request)
                dut.i_hc_window.value = window
                dut.i_hc_window_len.value = window_len
                dut.i_hc_record.value = record
            else:
                dut.i_hc_window.value = 0
                dut.i_hc_window_len.value = 0
                dut.i_hc_record.value = 0
            self._drive()

    def _drive(self):
        dut = self.dut
        if self.in_reset:
            dut.i_ahead.value = 0
            dut.i_side.value = 0
            dut.i_hv.value = 0
            return

        # The item T_AHEAD_STAGE cycles ahead announces itself now
        upcoming = self.items.popleft() if self.items else None
        self.ahead.append(upcoming)
        current = self.ahead.popleft()
        if isinstance(upcoming, Packet):
            dut.i_ahead.value = t.AHEAD.pack(
                bypass=int(upcoming.ahead_bypass), valid=1, module_id=upcoming.module_id, bank=upcoming.bank
            )
        elif upcoming == "maint":
            dut.i_ahead.value = t.AHEAD.pack(valid=1, module_id=32, bank=0)
        else:
            dut.i_ahead.value = 0

        if isinstance(current, Packet):
            slot = self.cycle % t.HC_DEPTH
            self._launch(current, slot)
        elif current == "maint":
            dut.i_hv.value = 0
            dut.i_side.value = t.SIDE.pack(valid=0, module_id=32, maint={"op": t.MAINT_WRITE, "addr": 5})
        else:
            dut.i_hv.value = 0
            dut.i_side.value = 0

    def _launch(self, packet, slot):
        dut = self.dut
        # Frame bytes past the window length stay in the window, and the header must end before them
        window = int.from_bytes(packet.frame[: t.WINDOW_BYTES].ljust(t.WINDOW_BYTES, b"\0"), "little")
        offsets = [packet.offsets.get(c, 0) for c in range(t.N_CONTAINERS)]
        headers = packet.headers + [Header(0, 0, 0)] * (t.N_PARSE_STEPS - len(packet.headers))
        record = t.RECORD.pack(
            offset=offsets,
            header_valid=(1 << len(packet.headers)) - 1,
            header_start=[h.start for h in headers],
            header_len=[h.length for h in headers],
            header_kind=[h.kind for h in headers],
        )
        self.cache[slot] = (window, packet.window_bytes, record)

        h = [0] * t.N_H
        w = [0] * t.N_W
        d = [0] * t.N_D
        for container, value in packet.values.items():
            if container < t.FIRST_W:
                h[container] = value
            elif container < t.FIRST_D:
                w[container - t.FIRST_W] = value
            else:
                d[container - t.FIRST_D] = value
        m = [0] * t.N_M
        m[0] = len(packet.frame) | (packet.module_id << t.M0_MODULE_LSB)
        m[1] = packet.m1
        if packet.m7 is None:
            packet.m7 = self.rng.getrandbits(32)
        m[7] = packet.m7
        dut.i_hv.value = t.HV.pack(h=h, w=w, d=d, m=m)
        egress_desc = 0
        if self.egress:
            egress_desc = {
                "out_port": self.rng.randrange(4),
                "slot": self.rng.randrange(128),
                "header_len": self.rng.randrange(1, 321),
                "header_cell1": {"bank": self.rng.randrange(4), "row": self.rng.randrange(2048)},
                "credit_spent": self.rng.randrange(2),
            }

        mask = lambda containers: sum(1 << c for c in containers)  # noqa: E731
        side_word = t.SIDE.pack(
            bypass=int(packet.bypass),
            egress_desc=egress_desc,
            valid=1,
            module_id=packet.module_id,
            bank=packet.bank,
            slot=slot,
            desc={"length": len(packet.frame), "payload_cells": 3, "header_cells": 1},
            drop=int(packet.drop),
            reason=packet.reason,
            extracted=mask(packet.extracted),
            written=mask(packet.written),
        )
        dut.i_side.value = side_word

        row = (packet.module_id, packet.bank)
        expected = deparse(
            packet,
            self.program(*row),
            n_outputs=self.n_outputs,
            ecc_double=row in self.double_rows and not packet.ahead_bypass,
            egress=self.egress,
        )
        self.expected[self.cycle + LATENCY] = (packet, expected, slot, t.SIDE.unpack(side_word))

    def _check_outputs(self):
        dut = self.dut
        if self.in_reset:
            return
        event = DROP_EV.unpack(int(dut.o_drop_event.value))
        ecc = t.ECC_EV.unpack(int(dut.o_ecc.value))
        if ecc["single_bit"] or ecc["double_bit"]:
            self.ecc_events.append(ecc)
        valid = int(dut.o_header_valid.value)
        entry = self.expected.pop(self.cycle, None)
        if not valid:
            if event["valid"]:
                self.errors.append(f"cycle {self.cycle}: drop event without a header")
            if entry is not None:
                self.errors.append(f"cycle {self.cycle}: header expected, none came")
            return
        if entry is None:
            self.errors.append(f"cycle {self.cycle}: unexpected header")
            return
        packet, expected, slot, side_in = entry
        release = int(dut.o_header_release.value)
        side = t.SIDE.unpack(int(dut.o_header_side.value))
        if side["slot"] != slot or side["module_id"] != packet.module_id:
            self.errors.append(f"cycle {self.cycle}: sideband of another packet")
        if side["egress_desc"] != side_in["egress_desc"] or side["bypass"] != side_in["bypass"]:
            self.errors.append(f"cycle {self.cycle}: egress_desc or bypass changed: {side['egress_desc']}")
        bridged = int(dut.o_header_bridged.value)
        if bridged != expected.bridged:
            self.errors.append(f"cycle {self.cycle}: bridged word {bridged:#x}, model says {expected.bridged:#x}")
        if side["desc"]["length"] != len(packet.frame) or side["desc"]["payload_cells"] != 3:
            self.errors.append(f"cycle {self.cycle}: descriptor changed")
        if release != int(expected.release):
            self.errors.append(
                f"cycle {self.cycle}: release {release}, model says {int(expected.release)}"
                f" (reason {expected.reason})"
            )
            return
        if expected.release:
            self.released += 1
            if not event["valid"] or event["reason"] != expected.reason or event["module_id"] != packet.module_id:
                self.errors.append(f"cycle {self.cycle}: drop event {event}, expected reason {expected.reason}")
            if side["reason"] != expected.reason or not side["drop"]:
                self.errors.append(f"cycle {self.cycle}: sideband reason {side['reason']}")
            if int(dut.o_header_len.value) != 0:
                self.errors.append(f"cycle {self.cycle}: release with header length {int(dut.o_header_len.value)}, not 0")
            self.results.append((packet, expected, None))
            return
        if event["valid"]:
            self.errors.append(f"cycle {self.cycle}: drop event for a header")
        length = int(dut.o_header_len.value)
        data = int(dut.o_header_data.value).to_bytes(HEADER_MAX_BYTES, "little")
        port = int(dut.o_header_port.value)
        if length != expected.length:
            self.errors.append(f"cycle {self.cycle}: length {length}, model says {expected.length}")
        elif data != expected.data:
            wrong = [i for i in range(HEADER_MAX_BYTES) if data[i] != expected.data[i]]
            listing = ", ".join(f"{i}: {data[i]:#04x} not {expected.data[i]:#04x}" for i in wrong[:6])
            self.errors.append(f"cycle {self.cycle}: {len(wrong)} bytes differ from the model ({listing})")
        if port != expected.port:
            self.errors.append(f"cycle {self.cycle}: port {port}, model says {expected.port}")
        self.checked += 1
        self.results.append((packet, expected, data[:length]))
