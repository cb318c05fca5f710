"""Switch port stage feeding mns_ingress with four ports, against both models.

The port model predicts every word on the bus, and the ingress model of
dv/ingress turns those words into launches, admissions, payload, end
requests and events.
"""

import random
from collections import Counter

import cocotb

from dv.ingress import ingress_types as t
from dv.ingress.ingress_env import BufferStub
from dv.ingress.ingress_model import Beat as WordBeat
from dv.ingress.ingress_model import CfgWrite, IngressModel
from dv.switch_port.switch_port_env import SwitchPortEnv, split_beats
from dv.switch_port.switch_port_model import FIRST_WORD_LATENCY, PORTS, Beat

LINE_RATE_GBPS = 50.0
MODULE_OF_PORT = [3, 7, 12, 32]
QUOTA_MODULE = 12
ONE_WORD_LAUNCH = FIRST_WORD_LATENCY + t.INGRESS_LATENCY - 1


class SwitchIngressEnv(SwitchPortEnv):
    def __init__(self, dut, rng):
        super().__init__(dut, rng, init_from_dut=True)
        self.buffer = BufferStub(self.log)
        self.cfg_queue = []
        self.cfg_log = []
        self.pending_admit = None
        self.pending_end = None
        self.launches = []
        self.admits = []
        self.payloads = []
        self.ends = []
        self.rx_events = Counter()
        self.drop_events = Counter()
        self.drive_hook = self.drive_ingress
        self.sample_hook = self.sample_ingress

    async def start(self):
        dut = self.dut
        dut.i_cfg.value = 0
        dut.i_scrub.value = 0
        dut.i_active_bank.value = 0
        dut.i_drop_mode.value = 0
        dut.i_maint_valid.value = 0
        dut.i_maint.value = 0
        dut.i_admit_result.value = 0
        dut.i_end_payload_head.value = 0
        dut.i_end_payload_cells.value = 0
        await super().start()

    def write(self, res, data, module=0, index=0):
        self.cfg_queue.append(CfgWrite(-1, res, module, index, data))

    def drive_ingress(self, cycle, in_reset):
        dut = self.dut
        if in_reset:
            self.pending_admit = None
            self.pending_end = None
        head, cells = 0, 0
        if self.pending_end is not None:
            head, cells = self.buffer.on_end(*self.pending_end)
        answer = 0
        if self.pending_admit is not None:
            answer = self.buffer.on_admit(*self.pending_admit)
        dut.i_admit_result.value = answer
        dut.i_end_payload_head.value = head
        dut.i_end_payload_cells.value = cells
        if self.cfg_queue and not in_reset and self.init_done:
            write = self.cfg_queue.pop(0)
            write.cycle = cycle
            self.cfg_log.append(write)
            dut.i_cfg.value = t.CFG.pack(valid=1, res=write.res, module_id=write.module, index=write.index, data=write.data)
        else:
            dut.i_cfg.value = 0

    def sample_ingress(self, cycle):
        dut = self.dut
        side = t.SIDE.unpack(int(dut.o_side.value))
        if side["valid"]:
            window = int(dut.o_window.value).to_bytes(t.WINDOW_BYTES, "little")
            window_len = int(dut.o_window_len.value)
            self.launches.append({"cycle": cycle, "side": side, "window": window, "window_len": window_len})
        self.pending_admit = None
        if int(dut.o_admit_valid.value):
            request = (cycle, int(dut.o_admit_module.value), int(dut.o_admit_cells.value), int(dut.o_admit_port.value))
            self.admits.append(request)
            self.pending_admit = request
        if int(dut.o_payload_valid.value):
            count = int(dut.o_payload_bytes.value)
            data = int(dut.o_payload_data.value).to_bytes(t.WORD_BYTES, "little")[:count]
            port = int(dut.o_payload_port.value)
            self.payloads.append((cycle, data, bool(int(dut.o_payload_last.value))))
            self.buffer.on_payload(cycle, port, data, bool(int(dut.o_payload_last.value)))
        self.pending_end = None
        if int(dut.o_end_valid.value):
            request = (cycle, int(dut.o_end_port.value), int(dut.o_end_module.value), bool(int(dut.o_end_keep.value)))
            self.ends.append(request)
            self.pending_end = request
        rx_event = t.COUNT_EV.unpack(int(dut.o_rx_event.value))
        if rx_event["valid"]:
            self.rx_events[(rx_event["module_id"], rx_event["bytes"])] += 1
        drop_event = t.DROP_EV.unpack(int(dut.o_drop_event.value))
        if drop_event["valid"]:
            self.drop_events[(drop_event["module_id"], drop_event["reason"])] += 1

    def check_ingress(self):
        """Compare the ingress outputs with the ingress model fed by the port model's words."""
        beats = [
            WordBeat(cycle - 1, word.data, word.last, word.start, word.error, word.port)
            for epoch, cycle, word in self.model_words
            if epoch == self.epoch
        ]
        model = IngressModel(self.buffer.decide, n_ports=PORTS)
        prediction = model.run(beats, self.cfg_log, lambda cycle: 0, lambda cycle: 0)
        errors = list(self.buffer.errors)

        # Launches, exact cycle and content
        expected = {launch["cycle"]: launch for launch in prediction.launches}
        seen = {launch["cycle"]: launch for launch in self.launches}
        for cycle in sorted(set(expected) | set(seen)):
            want, got = expected.get(cycle), seen.get(cycle)
            if want is None or got is None:
                errors.append(f"cycle {cycle}: launch seen {got is not None}, model {want is not None}")
                continue
            side, desc = got["side"], got["side"]["desc"]
            fields = {
                "module": side["module_id"],
                "length": desc["length"],
                "port": desc["in_port"],
                "header_cells": desc["header_cells"],
                "payload_cells": desc["payload_cells"],
            }
            for name, value in fields.items():
                if value != want[name]:
                    errors.append(f"cycle {cycle}: launch {name} {value}, model {want[name]}")
            if got["window"] != want["window"]:
                errors.append(f"cycle {cycle}: window of a {want['length']}-byte frame differs")
            if got["window_len"] != want["window_len"]:
                errors.append(f"cycle {cycle}: window length {got['window_len']} of a {want['length']}-byte frame, model {want['window_len']}")
            if side["bypass"] or t.EGRESS_DESC.pack(**side["egress_desc"]):
                errors.append(f"cycle {cycle}: launch sideband carries bypass or egress fields")

        # A long request may wait one cycle behind another port's short request
        got_admits = sorted(self.admits)
        for cycle, module, cells, port in prediction.admits:
            match = [item for item in got_admits if item[1:] == (module, cells, port) and cycle <= item[0] <= cycle + 1]
            if not match:
                errors.append(f"cycle {cycle}: no admission request for module {module}, {cells} cells, port {port}")
            else:
                got_admits.remove(match[0])
        if got_admits:
            errors.append(f"unexpected admission requests {got_admits[:3]}")

        # Payload and end requests per port
        for port in range(PORTS):
            want_payload = [frame.payload for cycle, module, keep, frame in prediction.ends if keep and frame.port == port]
            got_payload = [end["payload"] for end in self.buffer.ends if end["keep"] and end["port"] == port]
            if want_payload != got_payload:
                errors.append(f"port {port}: payload of {len(got_payload)} launched long frames differs from the model's {len(want_payload)}")
        want_ends = sorted((cycle, module, keep) for cycle, module, keep, _ in prediction.ends)
        got_ends = sorted((cycle, module, keep) for cycle, _, module, keep in self.ends)
        if want_ends != got_ends:
            errors.append(f"end requests differ, model {want_ends[:3]}, seen {got_ends[:3]}")
        if prediction.rx_events != self.rx_events:
            errors.append(f"rx events differ: model-only {prediction.rx_events - self.rx_events}, rtl-only {self.rx_events - prediction.rx_events}")
        if prediction.drop_events != self.drop_events:
            errors.append(f"drop events differ: model-only {prediction.drop_events - self.drop_events}, rtl-only {self.drop_events - prediction.drop_events}")

        for error in errors[:20]:
            self.log.error(error)
        assert not errors, f"{len(errors)} mismatches against the ingress model"
        reasons = Counter(t.REASON_NAMES[reason] for _, reason in prediction.verdicts)
        self.log.info("checked %d frames through ingress: %d launched, verdicts %s", len(prediction.verdicts), len(self.launches), dict(reasons))
        return prediction


def launch_latencies(env):
    """Cycles from first beat to launch of every launched one-word frame, found by its window."""
    bursts = {}
    for port, source in enumerate(env.sources):
        for burst in source.bursts:
            if burst.frame is not None and len(burst.frame) <= t.WORD_BYTES:
                bursts[(port, burst.frame.ljust(t.WINDOW_BYTES, b"\0"))] = burst
    latencies = Counter()
    for launch in env.launches:
        burst = bursts.get((launch["side"]["desc"]["in_port"], launch["window"]))
        if burst is not None:
            latencies[launch["cycle"] - burst.accepted[0]] += 1
    return latencies


def configure(env):
    for port, module in enumerate(MODULE_OF_PORT):
        env.write(t.RES_MODULE_ENABLE, 1, module=module)
        env.write(t.RES_PORT_DEFAULT, t.MAP_ROW.pack(module_id=module, valid=1), index=port)


@cocotb.test()
async def four_ports_into_ingress(dut):
    """Random frames on four ports at 50 Gb/s with errors, cuts and strays, launched by the ingress."""
    rng = random.Random(21)
    env = SwitchIngressEnv(dut, rng)
    await env.start()
    configure(env)
    env.buffer.policy = {QUOTA_MODULE: t.ADMIT_QUOTA}
    await env.wait_cycles(16)
    env.configure(gbps=LINE_RATE_GBPS)
    for port in range(PORTS):
        source = env.sources[port]
        for _ in range(45):
            size = rng.choice((60, 60, 64, 100, 128, 129, 192, 193, 256, 257, rng.randrange(60, 3000)))
            data = rng.randbytes(size)
            roll = rng.random()
            if roll < 0.06:
                source.send(data, env.cycle, error=True)
            elif roll < 0.1:
                beats = split_beats(data)
                source.send(data, env.cycle, beats=beats[: rng.randrange(1, len(beats) + 1)])
            elif roll < 0.13:
                source.send(data, env.cycle, start=False)
            else:
                source.send(data, env.cycle)
    await env.drain(40)
    env.check(latency_exact=False)
    prediction = env.check_ingress()
    assert len(prediction.launches) > 60, f"only {len(prediction.launches)} launches"

    latencies = launch_latencies(env)
    dut._log.info("first beat to launch of one-word frames: %s", dict(latencies))
    assert set(latencies) == {ONE_WORD_LAUNCH}, f"launch latencies {dict(latencies)}"


@cocotb.test()
async def short_beats_in_long_frames(dut):
    """A short beat inside a long frame stops its payload, and the port's next frame is launched whole."""
    rng = random.Random(23)
    env = SwitchIngressEnv(dut, rng)
    await env.start()
    configure(env)
    await env.wait_cycles(16)
    env.configure(gbps=LINE_RATE_GBPS)
    broken = 0
    for port in range(PORTS):
        source = env.sources[port]
        for _ in range(12):
            data = rng.randbytes(rng.randrange(300, 3000))
            beats = split_beats(data)
            position = rng.randrange(4, len(beats) - 1)
            beats[position] = Beat(beats[position].data[: rng.randrange(0, 32)], False, False)
            source.send(data, env.cycle, beats=beats)
            source.send(rng.randbytes(rng.randrange(257, 1500)), env.cycle)
            broken += 1
    await env.drain(40)
    prediction = env.check_ingress()
    errors = sum(1 for _, reason in prediction.verdicts if reason == t.DROP_MAC_ERROR)
    dut._log.info("%d frames with a short beat, %d dropped as MAC error", broken, errors)
    assert errors == broken, f"{errors} MAC errors for {broken} broken frames"


@cocotb.test()
async def minimum_frames_all_ports(dut):
    """60-byte frames back to back on four ports, one launch per cycle, nine cycles after the first beat."""
    rng = random.Random(22)
    env = SwitchIngressEnv(dut, rng)
    await env.start()
    configure(env)
    await env.wait_cycles(16)
    for _ in range(50):
        for port in range(PORTS):
            env.sources[port].send(rng.randbytes(60), env.cycle)
    await env.drain(40)
    env.check()
    prediction = env.check_ingress()
    assert len(env.launches) == 200, f"{len(env.launches)} of 200 frames launched"
    assert len(prediction.launches) == 200
    cycles = [launch["cycle"] for launch in env.launches]
    assert cycles == list(range(cycles[0], cycles[0] + 200)), "launches are not one per cycle"
    latencies = launch_latencies(env)
    dut._log.info("200 launches on consecutive cycles, first beat to launch %s", dict(latencies))
    assert latencies == {ONE_WORD_LAUNCH: 200}
