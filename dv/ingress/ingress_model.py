"""Reference model of the ingress front end, written from doc/ingress.rst.

The model takes the stimulus log of a run (accepted beats with their cycles,
configuration records with the cycle they were driven, and the drop-mode and
active-bank inputs per cycle) and predicts every output transaction. Cycle A
is the cycle in which a beat is accepted on the receive stream.
"""

from collections import Counter
from dataclasses import dataclass, field

from dv.ingress import ingress_types as t

# Cycle offsets from the accepted beat, doc/ingress.rst "Timing"
CLASSIFY_DELAY = 2  # tables seen by the first word
CHECK_DELAY = 3  # end checks, policers, short admission, module ahead
SECOND_DELAY = 2  # long admission at the second word
PAYLOAD_DELAY = 3
END_DELAY = 4
LAUNCH_DELAY = t.INGRESS_LATENCY
ECC_DELAY = 3
CFG_EFFECT = 2  # a record driven in cycle c is seen from cycle c + 2


@dataclass
class Beat:
    cycle: int
    data: bytes
    last: bool
    start: bool
    error: bool = False
    port: int = 0


@dataclass
class CfgWrite:
    cycle: int
    res: int
    module: int
    index: int
    data: int
    inject_single: bool = False
    inject_double: bool = False
    egress: bool = False


@dataclass
class Frame:
    port: int
    beats: list = field(default_factory=list)
    cut: bool = False
    data: bytes = b""
    length: int = 0
    error: bool = False

    @property
    def first_cycle(self):
        return self.beats[0].cycle

    @property
    def end_cycle(self):
        return self.beats[-1].cycle

    @property
    def long(self):
        return len(self.beats) >= 3 or (len(self.beats) == 2 and not self.beats[1].last)


@dataclass
class Prediction:
    launches: list = field(default_factory=list)
    aheads: list = field(default_factory=list)
    admits: list = field(default_factory=list)
    payloads: list = field(default_factory=list)
    ends: list = field(default_factory=list)
    rx_events: Counter = field(default_factory=Counter)
    drop_events: Counter = field(default_factory=Counter)
    ecc_events: list = field(default_factory=list)
    verdicts: list = field(default_factory=list)


class Tables:
    """Configuration state, each write seen from its record cycle + CFG_EFFECT."""

    def __init__(self, writes, n_ports):
        self.writes = sorted(writes, key=lambda write: write.cycle)
        self.n_ports = n_ports

    def _rows(self, res, cycle):
        for write in self.writes:
            if write.res == res and not write.egress and write.cycle + CFG_EFFECT <= cycle:
                yield write

    def vlan(self, vid, cycle):
        """(row, single, double) of the VLAN map row at a lookup cycle."""
        row, flips = {"valid": 0, "module_id": 0}, 0
        for write in self._rows(t.RES_VLAN_MAP, cycle):
            if write.index == vid:
                row = t.MAP_ROW.unpack(write.data & ((1 << 7) - 1))
                if row["module_id"] > t.OPERATOR_MODULE:
                    row["valid"] = 0
                flips = 2 if write.inject_double else 1 if write.inject_single else 0
        return row, flips == 1, flips == 2

    def vni_map(self, cycle):
        entries = [None] * t.VNI_ENTRIES
        for write in self._rows(t.RES_VNI_MAP, cycle):
            if write.index < t.VNI_ENTRIES:
                row = t.VNI_ROW.unpack(write.data & 0xFFFFFFFF)
                if row["module_id"] > t.OPERATOR_MODULE:
                    row["valid"] = 0
                entries[write.index] = row
        return entries

    def port_default(self, port, cycle):
        row = {"valid": 0, "module_id": 0}
        for write in self._rows(t.RES_PORT_DEFAULT, cycle):
            if write.index == port:
                row = t.MAP_ROW.unpack(write.data & 0x7F)
                if row["module_id"] > t.OPERATOR_MODULE:
                    row["valid"] = 0
        return row

    def enabled(self, module, cycle):
        value = False
        for write in self._rows(t.RES_MODULE_ENABLE, cycle):
            if write.module == module:
                value = bool(write.data & 1)
        return value

    def reserved(self, cycle):
        row = {"enable": 0, "port": 0}
        for write in self._rows(t.RES_RESERVED_PORT, cycle):
            row = t.RESERVED_ROW.unpack(write.data & 0xFFFFFF)
        return row


def header_fields(data, length):
    """Outer VID, UDP destination port and VNI of a first word, per the classification rules."""
    word = data[: t.WORD_BYTES].ljust(t.WORD_BYTES, b"\0")
    word_bytes = min(length, t.WORD_BYTES)
    word = word[:word_bytes].ljust(t.WORD_BYTES, b"\0")

    def half(position):
        return (word[position] << 8) | word[position + 1]

    tpids = (0x8100, 0x88A8)
    tags = 0
    if half(12) in tpids:
        tags = 1
        if half(16) in tpids:
            tags = 2
    vid = half(14) & 0xFFF if tags else None
    l3 = 14 + 4 * tags
    l3_type = half(12 + 4 * tags)
    version, ihl = word[l3] >> 4, word[l3] & 0xF
    udp = False
    l4 = None
    if l3_type == 0x0800 and version == 4 and ihl >= 5:
        fragment = ((word[l3 + 6] & 0x1F) << 8) | word[l3 + 7]
        udp = word[l3 + 9] == 17 and fragment == 0
        l4 = l3 + 4 * ihl
    elif l3_type == 0x86DD and version == 6:
        udp = word[l3 + 6] == 17
        l4 = l3 + 40
    if not udp or l4 + 8 > word_bytes:
        return vid, None, None
    dst_port = half(l4 + 2)
    vni = None
    if dst_port in (4789, 6081) and l4 + 16 <= word_bytes:
        vni = int.from_bytes(word[l4 + 12 : l4 + 15], "big")
    return vid, dst_port, vni


class Policers:
    """Token buckets, doc/ingress.rst "Policers"."""

    FULL = 1 << t.TOKEN_FRAC_W

    def __init__(self):
        self.rows = {}
        self.tokens = {}
        self.cycle = {}

    def write(self, module, row, cycle):
        # The row takes effect in cycle + 1 with full buckets
        self.rows[module] = row
        self.tokens[module] = {"packets": row["packets"]["burst"] * self.FULL, "bytes": row["bytes"]["burst"] * self.FULL}
        self.cycle[module] = cycle + 1

    def _advance(self, module, cycle):
        row = self.rows[module]
        steps = cycle - self.cycle[module]
        assert steps >= 0
        for kind in ("packets", "bytes"):
            limit = row[kind]["burst"] * self.FULL
            self.tokens[module][kind] = min(self.tokens[module][kind] + steps * row[kind]["rate"], limit)
        self.cycle[module] = cycle

    def check(self, module, length, cycle, apply):
        """(packets pass, bytes pass) of a packet checked in cycle, consuming when apply and both pass."""
        if module not in self.rows:
            return True, True
        self._advance(module, cycle)
        row = self.rows[module]
        costs = {"packets": 1, "bytes": length}
        passes = {}
        for kind in ("packets", "bytes"):
            passes[kind] = not row[kind]["enable"] or self.tokens[module][kind] // self.FULL >= costs[kind]
        if apply and passes["packets"] and passes["bytes"]:
            for kind in ("packets", "bytes"):
                limit = row[kind]["burst"] * self.FULL
                refilled = min(self.tokens[module][kind] + row[kind]["rate"], limit)
                if row[kind]["enable"]:
                    refilled -= costs[kind] * self.FULL
                self.tokens[module][kind] = refilled
            self.cycle[module] = cycle + 1
        return passes["packets"], passes["bytes"]


class IngressModel:
    def __init__(self, admit_policy, n_ports=1):
        """admit_policy(module, cells) gives the buffer's answer to a request."""
        self.admit_policy = admit_policy
        self.n_ports = n_ports

    # Frame assembly, doc/ingress.rst "Frame boundaries"
    def frames(self, beats):
        state = {}
        open_frames = {}
        frames, strays = [], []
        for beat in sorted(beats, key=lambda item: item.cycle):
            port = beat.port
            current = state.get(port, "idle")
            if beat.start:
                if current == "frame":
                    old = open_frames.pop(port)
                    old.cut = True
                    old.cut_cycle = beat.cycle
                    frames.append(old)
                frame = Frame(port=port, beats=[beat])
                if beat.last:
                    frames.append(frame)
                    state[port] = "idle"
                else:
                    open_frames[port] = frame
                    state[port] = "frame"
            elif current == "frame":
                open_frames[port].beats.append(beat)
                if beat.last:
                    frames.append(open_frames.pop(port))
                    state[port] = "idle"
            else:
                if current == "idle":
                    strays.append(beat)
                state[port] = "idle" if beat.last else "discard"
        for frame in frames:
            frame.data = b"".join(beat.data for beat in frame.beats)
            frame.length = min(len(frame.data), t.LEN_MAX)
            partial = any(len(beat.data) != t.WORD_BYTES for beat in frame.beats[:-1])
            ended = not frame.cut
            frame.error = partial or (ended and frame.beats[-1].error)
        return frames, strays

    def classify(self, frame, tables, prediction):
        cycle = frame.first_cycle + CLASSIFY_DELAY
        first_bytes = len(frame.beats[0].data)
        vid, dst_port, vni = header_fields(frame.beats[0].data, first_bytes)
        reserved = tables.reserved(cycle)
        reserved_hit = dst_port is not None and reserved["enable"] and dst_port == reserved["port"]
        if vid is not None:
            row, single, double = tables.vlan(vid, cycle - 1)
            if single or double:
                prediction.ecc_events.append((frame.first_cycle + ECC_DELAY, single, double, vid))
        if vni is not None:
            for entry in tables.vni_map(cycle):
                if entry and entry["valid"] and entry["vni"] == vni:
                    return entry["module_id"], t.DROP_NONE, reserved_hit
        if vid is not None:
            if double:
                return t.OPERATOR_MODULE, t.DROP_ECC, reserved_hit
            if row["valid"]:
                return row["module_id"], t.DROP_NONE, reserved_hit
        default = tables.port_default(frame.port, cycle)
        if default["valid"]:
            return default["module_id"], t.DROP_NONE, reserved_hit
        return t.OPERATOR_MODULE, t.DROP_UNCLASSIFIED, reserved_hit

    def run(self, beats, cfg_writes, drop_mode, active_bank):
        """drop_mode(cycle) and active_bank(cycle) give the input bit vectors."""
        prediction = Prediction()
        tables = Tables(cfg_writes, self.n_ports)
        frames, strays = self.frames(beats)
        for beat in strays:
            prediction.drop_events[(t.OPERATOR_MODULE, t.DROP_MAC_ERROR)] += 1

        # Long admission at the second word
        long_state = {}
        for frame in frames:
            frame.module, frame.class_reason, frame.reserved_hit = self.classify(frame, tables, prediction)
            if not frame.long:
                continue
            cycle = frame.beats[1].cycle + SECOND_DELAY
            module = frame.module
            disabled = not tables.enabled(module, cycle)
            reloading = bool((drop_mode(cycle) >> module) & 1)
            state = {"disabled": disabled, "reloading": reloading, "answer": None}
            if frame.class_reason == t.DROP_NONE and not disabled and not reloading and not frame.reserved_hit:
                answer = self.admit_policy(module, t.LONG_RESERVE_CELLS)
                prediction.admits.append((cycle, module, t.LONG_RESERVE_CELLS, frame.port))
                state["answer"] = answer
            long_state[id(frame)] = state

        # End checks in cycle order, policers and configuration writes interleaved
        policers = Policers()
        policer_writes = [
            write for write in cfg_writes if write.res == t.RES_POLICER and write.module <= 32 and not write.egress
        ]
        events = [(write.cycle + 1, 1, write) for write in policer_writes]
        events += [((frame.cut_cycle if frame.cut else frame.end_cycle) + CHECK_DELAY, 0, frame) for frame in frames]
        events.sort(key=lambda item: (item[0], item[1]))
        for cycle, kind, item in events:
            if kind == 1:
                policers.write(item.module, t.POLICER_ROW.unpack(item.data & ((1 << 128) - 1)), cycle)
                continue
            self.finish(item, cycle, tables, drop_mode, active_bank, policers, long_state.get(id(item)), prediction)
        return prediction

    def finish(self, frame, cycle, tables, drop_mode, active_bank, policers, long_state, prediction):
        module = frame.module
        end_accept = cycle - CHECK_DELAY
        granted = long_state is not None and long_state["answer"] == t.ADMIT_OK

        # Payload words of a granted long frame
        if granted:
            running = 0
            error = False
            sent = bytearray()
            for index, beat in enumerate(frame.beats):
                running = min(running + len(beat.data), t.LEN_MAX)
                error = error or (not beat.last and len(beat.data) != t.WORD_BYTES) or (beat.last and beat.error)
                if index >= 2 and running <= t.MAX_STREAM_BYTES and not error:
                    prediction.payloads.append((beat.cycle + PAYLOAD_DELAY, beat.data, beat.last and not frame.cut))
                    sent += beat.data
            frame.payload = bytes(sent)

        if frame.cut:
            length = min(sum(len(beat.data) for beat in frame.beats), t.LEN_MAX)
            prediction.rx_events[(module, length)] += 1
            prediction.drop_events[(module, t.DROP_MAC_ERROR)] += 1
            prediction.verdicts.append((frame, t.DROP_MAC_ERROR))
            if granted:
                prediction.ends.append((end_accept + END_DELAY, module, False, frame))
            return

        length = frame.length
        prediction.aheads.append((cycle, module, (active_bank(cycle) >> module) & 1))
        reason = frame.class_reason
        disabled = not tables.enabled(module, cycle) or (long_state is not None and long_state["disabled"])
        reloading = bool((drop_mode(cycle) >> module) & 1) or (long_state is not None and long_state["reloading"])
        if reason == t.DROP_NONE:
            if disabled:
                reason = t.DROP_MODULE_DISABLED
            elif reloading:
                reason = t.DROP_MODULE_RELOAD
            elif frame.reserved_hit:
                reason = t.DROP_RESERVED_PORT
            elif frame.error:
                reason = t.DROP_MAC_ERROR
            elif length < t.MIN_STREAM_BYTES:
                reason = t.DROP_RUNT
            elif length > t.MAX_STREAM_BYTES:
                reason = t.DROP_OVERSIZE
        packets_pass, bytes_pass = policers.check(module, length, cycle, reason == t.DROP_NONE)
        if reason == t.DROP_NONE:
            if not packets_pass:
                reason = t.DROP_PPS_POLICER
            elif not bytes_pass:
                reason = t.DROP_BPS_POLICER
        if frame.long:
            if reason == t.DROP_NONE and not granted:
                reason = t.DROP_BUFFER_QUOTA if long_state["answer"] == t.ADMIT_QUOTA else t.DROP_BUFFER_FULL
            header_cells = 2
            if granted:
                prediction.ends.append((end_accept + END_DELAY, module, reason == t.DROP_NONE, frame))
        else:
            header_cells = 2 if length > t.CELL_BYTES - 64 else 1
            if reason == t.DROP_NONE:
                prediction.admits.append((cycle, module, header_cells, frame.port))
                answer = self.admit_policy(module, header_cells)
                if answer == t.ADMIT_QUOTA:
                    reason = t.DROP_BUFFER_QUOTA
                elif answer != t.ADMIT_OK:
                    reason = t.DROP_BUFFER_FULL

        prediction.rx_events[(module, length)] += 1
        prediction.verdicts.append((frame, reason))
        if reason != t.DROP_NONE:
            prediction.drop_events[(module, reason)] += 1
            return
        window = frame.data[: t.WINDOW_BYTES].ljust(t.WINDOW_BYTES, b"\0")
        payload_cells = -(-(length - t.WINDOW_BYTES) // t.CELL_BYTES) if frame.long else 0
        prediction.launches.append(
            {
                "cycle": end_accept + LAUNCH_DELAY,
                "module": module,
                "bank": (active_bank(cycle) >> module) & 1,
                "length": length,
                "port": frame.port,
                "header_cells": header_cells,
                "payload_cells": payload_cells,
                "long": frame.long,
                "window": window,
                "window_len": min(length, t.WINDOW_BYTES),
            }
        )
