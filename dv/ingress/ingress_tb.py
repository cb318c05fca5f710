"""Ingress front end tests, checked against ingress_model."""

import random

import cocotb

from dv.ingress import ingress_types as t
from dv.ingress import packets as p
from dv.ingress.ingress_env import IngressEnv, frame_beats


def check_widths(dut):
    for signal, layout in (("o_side", t.SIDE), ("i_cfg", t.CFG), ("o_ecc", t.ECC_EV), ("o_ahead", t.AHEAD)):
        width = len(getattr(dut, signal))
        assert width == layout.width, f"{signal} is {width} bits, the model layout {layout.name} has {layout.width}"


async def started(dut):
    check_widths(dut)
    env = IngressEnv(dut)
    await env.start()
    return env


# Configuration records
def enable(env, module, on=True):
    env.write(t.RES_MODULE_ENABLE, int(on), module=module)


def vlan(env, vid, module, valid=1, **inject):
    env.write(t.RES_VLAN_MAP, t.MAP_ROW.pack(module_id=module, valid=valid), index=vid, **inject)


def vni(env, entry, value, module, valid=1):
    env.write(t.RES_VNI_MAP, t.VNI_ROW.pack(vni=value, module_id=module, valid=valid), index=entry)


def port_default(env, module, valid=1, port=0):
    env.write(t.RES_PORT_DEFAULT, t.MAP_ROW.pack(module_id=module, valid=valid), index=port)


def reserved_port(env, port, enable_bit=1):
    env.write(t.RES_RESERVED_PORT, t.RESERVED_ROW.pack(port=port, enable=enable_bit))


def policer(env, module, packets=(0, 0, 0), bytes_=(0, 0, 0)):
    """Each bucket as (enable, rate in 1/65536 per cycle, burst)."""
    row = t.POLICER_ROW.pack(
        packets={"enable": packets[0], "rate": packets[1], "burst": packets[2]},
        bytes={"enable": bytes_[0], "rate": bytes_[1], "burst": bytes_[2]},
    )
    env.write(t.RES_POLICER, row, module=module)


def tagged(vid, size, fill=0):
    return p.tcp_ipv4(size, vlans=((0x8100, vid),), fill=fill)


@cocotb.test()
async def classification_paths(dut):
    """VNI over VXLAN and Geneve on IPv4 and IPv6, VLAN, QinQ, port default and unclassified."""
    env = await started(dut)
    for module in range(1, 11):
        enable(env, module)
    enable(env, 32)
    vni(env, 3, 0x111111, 1)
    vni(env, 5, 0x222222, 9)
    vni(env, 10, 0x222222, 2)
    vni(env, 11, 0x444444, 40)
    vlan(env, 100, 3)
    vlan(env, 200, 4)
    vlan(env, 300, 6, valid=0)
    vlan(env, 400, 45)
    port_default(env, 5)
    await env.drain(4)

    cases = [
        ("vxlan ipv4", p.vxlan_ipv4(0x111111, 110)),
        ("geneve ipv4", p.geneve_ipv4(0x111111, 200)),
        ("vxlan ipv6, lowest duplicate entry", p.vxlan_ipv6(0x222222, 130)),
        ("geneve ipv6", p.geneve_ipv6(0x222222, 256)),
        ("vni wins over vlan", p.vxlan_ipv4(0x111111, 90, vlans=((0x8100, 100),))),
        ("vni miss falls to vlan", p.vxlan_ipv4(0x333333, 90, vlans=((0x8100, 100),))),
        ("ipv4 options under qinq", p.vxlan_ipv4(0x111111, 160, vlans=((0x88A8, 200), (0x8100, 100)), options=b"\x01" * 40)),
        ("geneve ipv6 under qinq", p.geneve_ipv6(0x111111, 150, vlans=((0x88A8, 100), (0x8100, 200)))),
        ("qinq outer vid", p.tcp_ipv4(64, vlans=((0x88A8, 200), (0x8100, 100)))),
        ("double c-tag", p.tcp_ipv4(70, vlans=((0x8100, 100), (0x8100, 200)))),
        ("single s-tag", p.tcp_ipv4(70, vlans=((0x88A8, 200),))),
        ("invalid vlan row", tagged(300, 80)),
        ("vlan row of module 45 is invalid", tagged(400, 80)),
        ("vni entry of module 40 is invalid", p.vxlan_ipv4(0x444444, 90)),
        ("untagged tcp", p.tcp_ipv4(60)),
        ("vxlan header past the frame", p.vxlan_ipv4(0x111111, 60, options=b"\x01" * 40)),
        ("udp to another port", p.udp_ipv4(4790, 100)),
        ("long vxlan", p.vxlan_ipv4(0x111111, 700, fill=3)),
        ("long qinq", p.tcp_ipv4(1500, vlans=((0x88A8, 200), (0x8100, 100)), fill=5)),
    ]
    for name, frame in cases:
        dut._log.info("sending %s (%d bytes)", name, len(frame))
        env.send(frame)
    for index, (name, frame) in enumerate(cases):
        env.send(frame, gap=index % 3)
    await env.drain()
    prediction = env.check()
    modules = {frame.module for frame, _ in prediction.verdicts}
    assert {1, 3, 4, 5, 9}.issubset(modules), f"classification reached only modules {sorted(modules)}"

    # Without a port default the rest is unclassified
    env.new_epoch(after_reset=False)
    port_default(env, 5, valid=0)
    await env.drain(4)
    for name, frame in cases[-8:]:
        env.send(frame)
    await env.drain()
    prediction = env.check()
    unclassified = sum(1 for _, reason in prediction.verdicts if reason == t.DROP_UNCLASSIFIED)
    assert unclassified >= 4, f"only {unclassified} unclassified frames"


@cocotb.test()
async def drop_reasons(dut):
    """Every ingress drop reason, the check order, and the admission answers."""
    env = await started(dut)
    for module in (1, 2, 3, 4, 5, 6, 8, 32):
        enable(env, module)
    for module in range(1, 9):
        vlan(env, 10 + module, module)
    reserved_port(env, 0x1234)
    policer(env, 2, packets=(1, 0, 2))
    policer(env, 3, bytes_=(1, 0, 200))
    policer(env, 8, packets=(1, 0x4000, 1))
    env.buffer.policy = {4: t.ADMIT_QUOTA, 5: t.ADMIT_FULL}
    await env.drain(4)
    env.drop_mode = 1 << 6

    env.send(tagged(17, 100))  # disabled
    env.send(tagged(16, 100))  # reloading
    env.send(p.udp_ipv4(0x1234, 100, vlans=((0x8100, 11),)))  # reserved port
    env.send(tagged(11, 100), error=True)  # MAC error
    env.send(tagged(11, 59))  # runt
    env.send(tagged(11, 20))
    env.send(tagged(11, 60))  # smallest frame
    env.send(tagged(11, 9212, fill=1))  # largest frame
    env.send(tagged(11, 9213, fill=2))  # oversize
    env.send(tagged(11, 10000, fill=2))
    for _ in range(3):
        env.send(tagged(12, 60))  # packet-rate policer, burst of two
    for _ in range(3):
        env.send(tagged(13, 100))  # bit-rate policer, 200 bytes
    env.send(tagged(14, 100))  # quota
    env.send(tagged(14, 600))  # long frame refused at its second word
    env.send(tagged(15, 250))  # full
    env.send(tagged(15, 900))
    env.send(tagged(17, 100), error=True)  # disabled before MAC error
    env.send(p.udp_ipv4(0x1234, 59, vlans=((0x8100, 11),)), error=True)  # reserved before MAC error
    env.send(p.tcp_ipv4(100), error=True)  # unclassified first
    env.send(tagged(16, 900))  # reloading long frame sends no payload
    for _ in range(12):
        env.send(tagged(18, 60))  # fractional refill, one packet in four
    await env.drain()
    prediction = env.check()
    reasons = {reason for _, reason in prediction.verdicts}
    wanted = {
        t.DROP_UNCLASSIFIED,
        t.DROP_MODULE_DISABLED,
        t.DROP_MODULE_RELOAD,
        t.DROP_RESERVED_PORT,
        t.DROP_MAC_ERROR,
        t.DROP_RUNT,
        t.DROP_OVERSIZE,
        t.DROP_PPS_POLICER,
        t.DROP_BPS_POLICER,
        t.DROP_BUFFER_QUOTA,
        t.DROP_BUFFER_FULL,
        t.DROP_NONE,
    }
    assert wanted <= reasons, f"reasons not reached: {sorted(t.REASON_NAMES[r] for r in wanted - reasons)}"

    # The reserved port drops nothing when disabled
    env.new_epoch(after_reset=False)
    env.drop_mode = 0
    reserved_port(env, 0x1234, enable_bit=0)
    await env.drain(4)
    env.send(p.udp_ipv4(0x1234, 100, vlans=((0x8100, 11),)))
    env.send(p.udp_ipv6(0x1234, 100, vlans=((0x8100, 11),)))
    await env.drain()
    prediction = env.check()
    assert [reason for _, reason in prediction.verdicts] == [t.DROP_NONE, t.DROP_NONE]


@cocotb.test()
async def back_to_back_minimum_frames(dut):
    """60-byte frames at one per cycle from the first cycle after init, launched 5 cycles after acceptance."""
    env = await started(dut)
    rng = random.Random(3)

    # Frames waiting for tready go in the first ready cycle, unclassified
    def queue_frames():
        for index in range(3):
            env.send(tagged(1, 60, fill=index))

    await env.reset(during_init=queue_frames)
    await env.drain()
    assert env.beats[0].cycle == env.first_ready, "the first beat was not taken in the first ready cycle"
    env.check()
    assert env.drop_events[(t.OPERATOR_MODULE, t.DROP_UNCLASSIFIED)] == 3

    env.new_epoch(after_reset=False)
    for module in range(1, 5):
        enable(env, module)
        vlan(env, module, module)
    await env.drain(4)
    for index in range(200):
        env.send(tagged(1 + rng.randrange(4), 60, fill=index))
    await env.drain()
    prediction = env.check()
    assert len(env.launches) == 200, f"{len(env.launches)} of 200 frames launched"
    for launch, beat in zip(env.launches, env.beats):
        assert launch["cycle"] - beat.cycle == t.INGRESS_LATENCY, "latency is not five cycles"
    cycles = [launch["cycle"] for launch in env.launches]
    assert cycles == list(range(cycles[0], cycles[0] + 200)), "launches are not one per cycle"
    dut._log.info("200 frames launched on consecutive cycles, latency %d", t.INGRESS_LATENCY)
    assert len(prediction.launches) == 200


@cocotb.test()
async def window_zeroing(dut):
    """A short frame after a long one carries zeros past its length."""
    env = await started(dut)
    enable(env, 1)
    port_default(env, 1)
    await env.drain(4)
    sizes = [600, 60, 900, 129, 300, 255, 1200, 256, 257, 128, 2000, 61]
    for index, size in enumerate(sizes):
        frame = bytes([0xFF] * size) if index % 2 == 0 else p.tcp_ipv4(size, fill=0xA0)
        env.send(frame)
    await env.drain()
    prediction = env.check()
    for launch in env.launches:
        length = launch["side"]["desc"]["length"]
        tail = launch["window"][min(length, t.WINDOW_BYTES) :]
        assert not any(tail), f"window of a {length}-byte frame has stale bytes"
    assert len(prediction.launches) == len(sizes)


@cocotb.test()
async def start_bit_rules(dut):
    """Reset in mid-frame, a start beat inside a frame, and stray beats."""
    env = await started(dut)
    for module in (1, 2):
        enable(env, module)
    vlan(env, 1, 1)
    vlan(env, 2, 2)
    await env.drain(4)

    # Reset with three of six beats of a frame accepted
    interrupted = frame_beats(tagged(1, 700, fill=9))
    env.send_beats(interrupted[:3])
    while len(env.beats) < 3:
        await env.wait_cycles(1)
    dut._log.info("cycle %d: reset in mid-frame", env.cycle)

    def resume():
        env.send_beats(interrupted[3:])

    await env.reset(during_init=resume)
    for module in (1, 2):
        enable(env, module)
        vlan(env, module, module)
    await env.drain(4)
    assert env.beats[0].cycle == env.first_ready, "the rest of the frame was not offered in the first ready cycle"
    env.send(tagged(2, 60))
    await env.drain()
    prediction = env.check()
    assert env.drop_events[(t.OPERATOR_MODULE, t.DROP_MAC_ERROR)] == 1, "the rest of the frame was not counted once"
    assert [launch["side"]["module_id"] for launch in env.launches] == [2], "only the new frame may launch"

    # A start beat cuts frames of one, two and three beats
    env.new_epoch(after_reset=False)
    for size in (300, 200, 700):
        beats = frame_beats(tagged(1, size, fill=size & 0xFF))
        env.send_beats(beats[: len(beats) - 1 if size != 700 else 3])
        env.send(tagged(2, 60))
    long_cut = frame_beats(tagged(1, 900, fill=4))
    env.send_beats(long_cut[:4])
    env.send(tagged(2, 400, fill=8))
    await env.drain()
    prediction = env.check()
    cuts = [frame for frame, _ in prediction.verdicts if frame.cut]
    assert len(cuts) == 4, f"{len(cuts)} cut frames"
    assert any(not keep for _, _, _, keep in env.ends), "no end request returned a cut frame"

    # Stray beats where a frame should begin
    env.new_epoch(after_reset=False)
    stray = frame_beats(tagged(1, 400), start=False)
    env.send_beats(stray)
    env.send_beats(frame_beats(tagged(1, 60), start=False))
    env.send(tagged(2, 60))
    env.send_beats(frame_beats(tagged(1, 300), start=False)[:2])
    env.send(tagged(2, 100), gap=2)
    await env.drain()
    env.check()
    assert env.drop_events[(t.OPERATOR_MODULE, t.DROP_MAC_ERROR)] == 3, "stray runs not counted once each"


@cocotb.test()
async def long_frames(dut):
    """Payload words of long frames, the end request and the payload chain in the descriptor."""
    env = await started(dut)
    for module in range(1, 6):
        enable(env, module)
        vni(env, module, 0x1000 + module, module)
    await env.drain(4)
    rng = random.Random(5)
    sizes = [257, 300, 383, 384, 385, 511, 512, 513, 1000, 1500, 4096, 8999, 9000, 9100, 9212]
    for size in sizes + rng.sample(range(257, 9213), 10):
        module = 1 + rng.randrange(5)
        env.send(p.vxlan_ipv4(0x1000 + module, size, fill=rng.randrange(256)), gap=rng.choice((0, 0, 1, 3)))
    await env.drain(60)
    prediction = env.check()
    launched = sum(1 for launch in prediction.launches if launch["long"])
    assert launched == len(sizes) + 10, f"{launched} long frames launched"
    assert all(end["keep"] for end in env.buffer.ends), "a launched frame returned its cells"

    # A MAC error on the last beat stops the payload before that beat
    env.new_epoch(after_reset=False)
    for size in (300, 400, 700, 9212):
        env.send(p.vxlan_ipv4(0x1001, size, fill=size & 0xFF), error=True)
        env.send(p.vxlan_ipv4(0x1002, 1000, fill=9))
    await env.drain(60)
    prediction = env.check()
    errors = [frame for frame, reason in prediction.verdicts if reason == t.DROP_MAC_ERROR]
    assert len(errors) == 4, f"{len(errors)} frames dropped as MAC error"
    assert sum(1 for end in env.buffer.ends if end["keep"]) == 4, "the frames after the errors were not launched"
    lasts = sum(1 for _, _, last in env.payloads if last)
    assert lasts == 4, f"{lasts} last payload words, only the four good frames may send one"


@cocotb.test()
async def length_saturation(dut):
    """Frames longer than the length field report 16,383 bytes, are dropped as oversize and leave no length behind."""
    env = await started(dut)
    enable(env, 1)
    vlan(env, 11, 1)
    await env.drain(4)

    # Each oversize frame is followed by a short one, whose length starts again from zero
    sizes = (t.LEN_MAX, t.LEN_MAX + 1, t.LEN_MAX + 128, 20000)
    for size in sizes:
        env.send(tagged(11, size, fill=size & 0xFF))
        env.send(tagged(11, 100))
    await env.drain(200)
    prediction = env.check()
    reasons = [reason for _, reason in prediction.verdicts]
    assert reasons == [t.DROP_OVERSIZE, t.DROP_NONE] * len(sizes), f"verdicts {reasons}"
    assert prediction.rx_events[(1, t.LEN_MAX)] == len(sizes), f"receive events {dict(prediction.rx_events)}"
    dut._log.info("frames of %s bytes reported as %d bytes and dropped as oversize", sizes, t.LEN_MAX)


@cocotb.test()
async def maintenance_slots(dut):
    """Maintenance slots take cycles without a frame end, with the module ahead two cycles earlier."""
    env = await started(dut)
    enable(env, 1)
    port_default(env, 1)
    await env.drain(4)
    rng = random.Random(7)
    for index in range(150):
        env.send(p.tcp_ipv4(60 + rng.randrange(200), fill=index), gap=rng.choice((0, 0, 0, 1)))
        if index % 3 == 0:
            env.maint(1 + index % 2, index * 37 % 32768, index)
    await env.drain()
    env.check()
    assert len(env.maint_sent) == 50, f"{len(env.maint_sent)} of 50 maintenance requests taken"
    launches = {launch["cycle"] for launch in env.launches}
    aheads = {cycle: module for cycle, module, _ in env.aheads}
    seen = {cycle: word for cycle, word, _ in env.maint_seen}
    for cycle, word in env.maint_sent:
        slot = cycle + 1 + t.T_AHEAD
        assert seen.get(slot) == word, f"maintenance taken in cycle {cycle} not in slot {slot}"
        assert slot not in launches, f"maintenance slot {slot} shares a launch"
        assert aheads.get(slot - t.T_AHEAD) == t.OPERATOR_MODULE, f"no ahead for maintenance slot {slot}"
    assert len(seen) == len(env.maint_sent), "a maintenance slot appeared twice"
    dut._log.info("%d maintenance slots between %d launches", len(seen), len(launches))


@cocotb.test()
async def vlan_map_ecc(dut):
    """A corrected VLAN row classifies, an uncorrectable one drops the frame as ECC."""
    env = await started(dut)
    for module in (1, 2, 3):
        enable(env, module)
    vlan(env, 50, 1, inject_single=True)
    vlan(env, 51, 2, inject_double=True)
    vlan(env, 52, 3)
    await env.drain(4)
    for vid in (50, 51, 52, 51, 50):
        env.send(tagged(vid, 100))
    await env.drain()
    prediction = env.check()
    assert [reason for _, reason in prediction.verdicts] == [0, t.DROP_ECC, 0, t.DROP_ECC, 0]
    assert len(env.ecc_events) == 4, f"{len(env.ecc_events)} ECC events"


@cocotb.test()
async def random_traffic(dut):
    """Random frames, tables, policers, drop mode, bank flips and buffer answers, with a reset in mid-traffic."""
    env = await started(dut)
    rng = random.Random(11)
    modules = list(range(0, 12)) + [32]
    for module in modules:
        enable(env, module, on=rng.random() < 0.85)
        vlan(env, 100 + module, module)
        vni(env, module, 0x5000 + module, module)
    port_default(env, 32)
    for module in (2, 5, 9):
        policer(env, module, packets=(1, rng.randrange(0x40, 0x200), 2), bytes_=(1, rng.randrange(0x4000, 0x20000), 1600))
    reserved_port(env, 4000)
    env.buffer.policy = {7: t.ADMIT_QUOTA, 8: t.ADMIT_FULL}
    await env.drain(4)

    def random_frame(index):
        module = rng.choice(modules)
        size = rng.choice((60, 60, 64, 100, 128, 129, 192, 193, 256, 257, 400, 1500, rng.randrange(20, 3000)))
        kind = rng.randrange(6)
        if kind == 0:
            return p.vxlan_ipv4(0x5000 + module, size, fill=index)
        if kind == 1:
            return p.geneve_ipv6(0x5000 + module, size, fill=index)
        if kind == 2:
            return tagged(100 + module, size, fill=index)
        if kind == 3:
            return p.tcp_ipv4(size, vlans=((0x88A8, 100 + module), (0x8100, 7)), fill=index)
        if kind == 4:
            return p.udp_ipv4(rng.choice((4000, rng.randrange(65536))), size, vlans=((0x8100, 100 + module),), fill=index)
        return p.tcp_ipv4(size, fill=index)

    async def burst(count, flips):
        for index in range(count):
            env.send(random_frame(index), error=rng.random() < 0.05, gap=rng.choice((0, 0, 0, 1, 2)))
            if rng.random() < 0.03:
                env.send_beats(frame_beats(random_frame(index), start=False)[:2])
        while env.queue:
            await env.wait_cycles(rng.randrange(1, 40))
            if flips:
                env.drop_mode = rng.getrandbits(33) & rng.getrandbits(33) & rng.getrandbits(33)
                env.active_bank = rng.getrandbits(33)

    await burst(300, flips=True)
    await env.drain(60)
    prediction = env.check()
    assert len(prediction.launches) > 50 and len(prediction.launches) < len(prediction.verdicts)

    # Reset in mid-traffic, then traffic again from the first cycle after init
    for index in range(40):
        env.send(random_frame(index))
    await env.wait_cycles(30)
    dut._log.info("cycle %d: reset in mid-traffic", env.cycle)

    def resume():
        for index in range(3):
            env.send(random_frame(index))

    await env.reset(during_init=resume)
    for module in modules:
        enable(env, module)
        vlan(env, 100 + module, module)
        vni(env, module, 0x5000 + module, module)
    await burst(150, flips=False)
    await env.drain(60)
    env.check()
    assert env.beats[0].cycle == env.first_ready


@cocotb.test()
async def window_length(dut):
    """The window length is the frame length up to 256 bytes and 256 beyond, in the cycle of the window."""
    env = await started(dut)
    enable(env, 1)
    vlan(env, 11, 1)
    await env.drain(4)
    sizes = [60, 61, 64, 128, 129, 200, 255, 256, 257, 300, 383, 384, 385, 1000, 1500, 9212]
    for size in sizes:
        env.send(tagged(11, size, fill=size & 0xFF), gap=size % 3)
    await env.drain(60)
    prediction = env.check()
    lengths = [(launch["side"]["desc"]["length"], launch["window_len"]) for launch in env.launches]
    dut._log.info("frame and window lengths %s", lengths)
    assert [length for length, _ in lengths] == sizes, "not every frame was launched"
    for length, window_len in lengths:
        assert window_len == min(length, t.WINDOW_BYTES), f"{length}-byte frame has window length {window_len}"
    assert len(prediction.launches) == len(sizes)


@cocotb.test()
async def egress_records_ignored(dut):
    """Records with the egress select, among them the egress enable of code 0x04, leave the ingress tables alone."""
    env = await started(dut)
    env.write(t.RES_MODULE_ENABLE, 1, module=2, egress=True)
    env.write(t.RES_VLAN_MAP, t.MAP_ROW.pack(module_id=1, valid=1), index=12, egress=True)
    env.write(t.RES_PORT_DEFAULT, t.MAP_ROW.pack(module_id=2, valid=1), index=0, egress=True)
    env.write(t.RES_RESERVED_PORT, t.RESERVED_ROW.pack(port=0x1234, enable=1), egress=True)
    enable(env, 1)
    vlan(env, 11, 2)
    vlan(env, 13, 1)
    await env.drain(4)
    env.send(tagged(11, 100))  # module 2, enabled only by the egress record
    env.send(tagged(12, 100))  # VID 12 mapped only by the egress record
    env.send(p.tcp_ipv4(100))  # port default set only by the egress record
    env.send(p.udp_ipv4(0x1234, 100, vlans=((0x8100, 13),)))  # reserved port set only by the egress record
    await env.drain()
    prediction = env.check()
    verdicts = [reason for _, reason in prediction.verdicts]
    dut._log.info("verdicts %s", [t.REASON_NAMES[reason] for reason in verdicts])
    assert verdicts == [t.DROP_MODULE_DISABLED, t.DROP_UNCLASSIFIED, t.DROP_UNCLASSIFIED, t.DROP_NONE]
