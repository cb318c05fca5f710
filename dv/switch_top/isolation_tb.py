"""Switch top-level isolation tests"""

import random

import cocotb
from cocotb.triggers import ClockCycles
from scapy.layers.inet import IP, UDP
from scapy.layers.l2 import Dot1Q, Ether

from dv.model.image import ImageBuilder
from dv.model.mns_model import BlockModel
from dv.model.mns_model import constants as c
from dv.model.traffic import frame_for, mac_text, random_size
from dv.switch_top.switch_env import (
    N_PORTS,
    SwitchEnv,
    deal,
    model_beats,
    offer_on_ports,
    operator_on_every_port,
)
from dv.switch_top.switch_ports import SwitchPorts
from dv.switch_top.switch_tb import IMAGE_DIR, TENANT_IMAGE, forward_image, tagged_frame
from dv.top.isolation_tb import (
    ATTACKED_MODULES,
    BYTE_BURST,
    BYTE_RATE,
    ECC_MODULE,
    OTHER_SIZES,
    PACKET_BURST,
    PACKET_RATE,
    POLICED_BYTES,
    POLICED_BYTES_SIZE,
    POLICED_PACKETS,
    POLICER_PERIODS,
    RESERVED_PORT,
    STATEFUL_KINDS,
    check_ecc_log,
    clear_ecc_flags,
    drop_mode_reload_sequence,
    ecc_stimulus,
    entry_location,
    parser_double_bit_sequence,
    placed_tenants,
    probe_frames,
    rate_text,
    read_counters,
    reserved_frames,
    stateful_double_bit_sequence,
    vlan_map_double_bit_sequence,
)

# Tests that fail on a known design fault, each with its reason
KNOWN_FAILURES = {}

# Frames of other modules around each reserved-port frame
BACKGROUND_PER_ATTACK = 2
ECC_FRAMES = 1200


async def tenant_start(env: SwitchEnv, builder: ImageBuilder | None = None):
    """Reset, the tenant image and module 32 classified on every port."""
    await env.start()
    await env.load_image(TENANT_IMAGE)
    await env.configure(operator_on_every_port(builder))


def per_port(frames, notes_of) -> list:
    """How many frames of each receive port carry a note that notes_of accepts."""
    return [sum(1 for frame in frames if frame.port == port and notes_of(frame.note)) for port in range(N_PORTS)]


@cocotb.test()
async def reserved_port_frames(dut):
    """Reserved-port frames of six modules on every port, among other modules' traffic, change no table."""
    env = await SwitchEnv.create(dut)
    reserved = ImageBuilder()
    reserved.reserved_port(RESERVED_PORT)
    await tenant_start(env, reserved)
    members = placed_tenants()
    attacked = ATTACKED_MODULES
    stateless = [tenant for tenant in members if tenant.kind not in STATEFUL_KINDS]
    generator = random.Random(12)
    probes = deal(probe_frames(stateless, 13))

    # Tables before
    env.log.info("cycle %d: probe frames of %d stateless modules on four ports", env.cycle, len(stateless))
    await offer_on_ports(env, probes)
    await env.drain()
    first = len(env.tx_seen)
    before = await read_counters(env, attacked)
    syncs = await env.read(c.REG_SYNC_COUNT)

    # Every reserved-port frame of every attacked module on each port, between frames of the other modules
    others = [tenant for tenant in members if tenant.module not in attacked]
    lanes = []
    for port in range(N_PORTS):
        lane = []
        for module in attacked:
            for frame in reserved_frames(members[module], generator):
                lane.append((frame, f"{module}:reserved"))
                for _ in range(BACKGROUND_PER_ATTACK):
                    tenant = generator.choice(others)
                    size = random_size(generator, 0.05)
                    lane.append((frame_for(tenant, generator, size, hit=generator.random() < 0.9), f"{tenant.module}:other"))
        generator.shuffle(lane)
        lanes.append(lane)
    attack_first = len(env.rx_done)
    env.log.info("cycle %d: %d frames on four ports, reserved-port frames among them", env.cycle, sum(map(len, lanes)))
    await offer_on_ports(env, lanes)
    await env.drain()
    attack_frames = env.rx_done[attack_first:]
    after_attack = len(env.tx_seen)

    # Dropped as reserved port on every port, and counted against their modules alone
    leaked = [module for module, _, _ in env.tx_seen[first:after_attack] if module in attacked]
    assert not leaked, f"{len(leaked)} packets of attacked modules left during the reserved-port frames"
    reserved_seen = [frame for frame in attack_frames if frame.note.endswith(":reserved")]
    wrong = [frame.note for frame in reserved_seen if frame.outcome.reason != c.DROP_RESERVED_PORT]
    assert not wrong, f"model outcomes other than reserved port for {wrong}"
    ports = per_port(reserved_seen, lambda note: True)
    env.log.info("reserved-port frames per receive port %s", ports)
    assert all(ports), f"reserved-port frames per port {ports}"
    others_sent = sum(1 for frame in attack_frames if frame.note.endswith(":other"))
    others_left = sum(1 for module, _, _ in env.tx_seen[first:after_attack] if module not in attacked)
    during = await read_counters(env, attacked)
    for module in attacked:
        delta = [seen - old for seen, old in zip(during[module], before[module])]
        frames = [frame for frame in reserved_seen if frame.note == f"{module}:reserved"]
        expected = [0] * c.N_COUNTERS
        expected[c.COUNTER_RX_PACKETS] = len(frames)
        expected[c.COUNTER_RX_BYTES] = sum(len(frame.data) for frame in frames)
        expected[3 + c.DROP_RESERVED_PORT] = len(frames)
        env.log.info("module %d: %d reserved-port frames, counter changes %s", module, len(frames), delta)
        assert delta == expected, f"module {module}: counters moved by {delta}, expected {expected}"
    env.log.info("%d frames of other modules sent beside them, %d packets left", others_sent, others_left)
    assert others_left, "no other module's packet left beside the reserved-port frames"

    # The records inside them were never decoded
    assert await env.read(c.REG_SYNC_COUNT) == syncs, "a sync record inside a data frame was counted"
    assert await env.read(c.REG_MGMT_ERROR_COUNT) == 0
    for register in (
        c.REG_DROP_MODE_LO,
        c.REG_DROP_MODE_HI,
        c.REG_ACTIVE_BANK_LO,
        c.REG_ACTIVE_BANK_HI,
        c.REG_COMMIT_PENDING_LO,
        c.REG_COMMIT_PENDING_HI,
        c.REG_COMMIT_DONE_LO,
        c.REG_COMMIT_DONE_HI,
    ):
        assert await env.read(register) == 0, f"register {register:#06x} changed"

    # Tables after: the same probes give the same packets on the same outputs and the same counts
    await offer_on_ports(env, probes)
    await env.drain()
    after = await read_counters(env, attacked)
    old_outputs, new_outputs = env.outputs(0, first), env.outputs(after_attack)
    assert new_outputs == old_outputs, "the probes leave with other bytes or on other outputs after the reserved-port frames"
    for module in attacked:
        if members[module].kind in STATEFUL_KINDS:
            continue
        second_pass = [seen - old for seen, old in zip(after[module], during[module])]
        assert second_pass == before[module], f"module {module}: probe counters {second_pass}, first time {before[module]}"
    env.log.info("%d probe packets identical before and after the reserved-port frames", first)

    # The port only where it is the outer UDP destination, and not once disabled
    tenant = members[7]
    near_miss = (
        Ether(dst="02:00:00:00:00:ff", src="02:00:00:00:00:fe")
        / Dot1Q(vlan=tenant.vlan)
        / IP(src="10.9.9.9", dst="10.8.8.8")
        / UDP(sport=RESERVED_PORT, dport=80)
    )
    for port in range(N_PORTS):
        await env.send(bytes(near_miss).ljust(60, b"\0"), note=f"{tenant.module}:source", port=port)
    disable = ImageBuilder()
    disable.reserved_port(RESERVED_PORT, enable=False)
    await env.configure(disable)
    for port in range(N_PORTS):
        await env.send(reserved_frames(members[5], generator)[1], note="5:disabled", port=port)
    await env.finish()
    for frame in env.rx_done[-2 * N_PORTS :]:
        assert frame.outcome.reason != c.DROP_RESERVED_PORT, f"frame '{frame.note}' on port {frame.port} dropped as reserved port"


@cocotb.test()
async def action_entry_double_bit_error(dut):
    """A double-bit error in one action row drops only the packets that hit it, on every port.

    The same frames run twice on the four ports, before and after the
    injection, and every other module's packets must leave with the same
    bytes on the same outputs in the same order.
    """
    env = await SwitchEnv.create(dut)
    await tenant_start(env)
    members = placed_tenants({ECC_MODULE: "l2"})
    target = members[ECC_MODULE]
    stage = target.stage
    mac = target.macs[0]
    probe = bytearray(frame_for(target, random.Random(0), 60))
    probe[0:6] = mac.to_bytes(6, "big")
    row, contents = entry_location(bytes(probe), stage)
    env.log.info("module %d, MAC %s: action row %d of stage %d", ECC_MODULE, mac_text(mac), row, stage)
    lanes = deal(ecc_stimulus(members, mac, ECC_FRAMES))
    entry_note = f"{ECC_MODULE}:entry"

    # First run, no error
    await offer_on_ports(env, lanes)
    await env.drain()
    first_frames, first_packets = len(env.rx_done), len(env.tx_seen)
    assert await env.read(c.REG_ECC_DOUBLE_LO) == 0 and await env.read(c.REG_ECC_DOUBLE_HI) == 0
    assert not await env.read(c.REG_IRQ_STATUS) & c.IRQ_ECC_DOUBLE
    assert await env.read(c.REG_ECC_LOG) == 0, "ECC_LOG valid before any error"

    # Rewrite the action row with two check bits flipped
    await env.write(c.REG_IRQ_ENABLE, c.IRQ_ECC_DOUBLE)
    await env.write(c.REG_ERR_INJECT, c.RES_ACTION | stage << 8 | c.ERR_INJECT_DOUBLE | c.ERR_INJECT_ARM)
    env.model.arm_injection(c.RES_ACTION, stage, double=True)
    injected = ImageBuilder()
    injected.write(c.RES_ACTION, contents, stage=stage, index=row)
    await env.configure(injected)
    assert not await env.read(c.REG_ERR_INJECT) & c.ERR_INJECT_ARM, "ERR_INJECT still armed after the write"
    assert not dut.irq.value, "interrupt raised before any packet read the row"

    # Second run, the same frames on the same ports
    await offer_on_ports(env, lanes)
    await env.drain()
    env.report_outcomes()

    # The entry's frames dropped as ECC on every port, and no other frame of the module
    second = env.rx_done[first_frames:]
    hits = [frame for frame in second if frame.note == entry_note]
    dropped = [frame for frame in second if frame.outcome.reason == c.DROP_ECC]
    ports = per_port(hits, lambda note: True)
    env.log.info("entry frames per receive port %s, %d dropped as ECC in all", ports, len(dropped))
    assert all(ports), f"entry frames per port {ports}"
    assert dropped == hits, "other frames than the entry's dropped as ECC"
    counted = await env.read_counter(ECC_MODULE, 3 + c.DROP_ECC)
    assert counted == len(hits), f"{counted} ECC drops counted, {len(hits)} frames hit the entry"

    # Flags, log and interrupt of that module only, as the model gives them
    await check_ecc_log(env, (0x40 + 8 * stage + 5, row, ECC_MODULE), ECC_MODULE)
    assert await env.read(c.REG_ECC_CORRECTED) == 0

    # Module 12 lost the entry's packets only, on each output
    first_out, second_out = env.outputs(0, first_packets), env.outputs(first_packets)
    delivered = [
        frame for frame in env.rx_done[:first_frames] if frame.outcome.module == ECC_MODULE and not frame.outcome.dropped
    ]
    for output in range(N_PORTS):
        earlier = [frame for frame in delivered if frame.outcome.port == output]
        packets = first_out.get((ECC_MODULE, output), [])
        assert len(packets) == len(earlier), f"output {output}: {len(packets)} packets of module {ECC_MODULE}"
        kept = [data for data, frame in zip(packets, earlier) if frame.note != entry_note]
        assert second_out.get((ECC_MODULE, output), []) == kept, f"output {output}: module {ECC_MODULE} lost other packets"

    # Stateless modules repeat their first run, the others follow a model run without the error
    stateless = {tenant.module for tenant in members if tenant.kind not in STATEFUL_KINDS} - {ECC_MODULE}
    keys = set(first_out) | set(second_out)
    changed = sorted(key for key in keys if key[0] in stateless and first_out.get(key) != second_out.get(key))
    assert not changed, f"(module, output) {changed} sent other packets after the injection"
    reference = BlockModel(instant_egress=True, outputs=N_PORTS)
    reference.load_image(TENANT_IMAGE)
    reference.load_words(operator_on_every_port().words())
    predicted = {}
    for position, frame in enumerate(env.rx_done):
        outcome = reference.receive(frame.data, frame.mac_error, beats=model_beats(frame), cut=frame.cut, port=frame.port)
        if position >= first_frames and outcome.packet is not None:
            predicted.setdefault((outcome.module, outcome.port), []).append(outcome.packet)
    keys = set(predicted) | set(second_out)
    differing = sorted(key for key in keys if key[0] != ECC_MODULE and predicted.get(key) != second_out.get(key))
    assert not differing, f"(module, output) {differing} differ from a run without the injection"
    env.log.info(
        "second run: %d packets of other modules on %d outputs equal to a run without the error, module %d lost its %d "
        "entry hits only",
        sum(len(packets) for key, packets in second_out.items() if key[0] != ECC_MODULE),
        len({key[1] for key in second_out}),
        ECC_MODULE,
        len(hits),
    )

    # Clearing the flag drops the interrupt and keeps the log
    logged = await clear_ecc_flags(env, ECC_MODULE)
    await ClockCycles(dut.clk, 4)
    assert await env.read(c.REG_ECC_DOUBLE_LO) == 0
    assert not dut.irq.value, "o_irq still high after the cause was cleared"
    assert await env.read(c.REG_ECC_LOG) == logged, "ECC_LOG changed without a new error"
    await env.finish()


@cocotb.test()
async def policers_at_line_rate(dut):
    """Packet and byte buckets of two modules below their load on four ports, the others at line rate and untouched.

    The frames of the NIC test are offered in periods of ten, frame k of
    period p on port (k + p) mod 4, so that each policed module sends on
    every port. Each policed module is offered more than its rate, and the
    longest gap between two of its checks refills well under its burst, so
    the bucket stays below its burst once traffic runs. The admitted cost
    over the checks from t0 to t1 then lies between R * (t1 - t0 + 1) and
    that plus the burst.
    """
    env = await SwitchEnv.create(dut)
    await env.start()
    await env.load_image(forward_image(IMAGE_DIR / "forward_policers.img"))
    policers = ImageBuilder()
    policers.policer(POLICED_PACKETS, packet_rate=PACKET_RATE, packet_burst=PACKET_BURST, byte_rate=100 << 16, byte_burst=20000)
    policers.policer(POLICED_BYTES, packet_rate=1 << 15, packet_burst=64, byte_rate=BYTE_RATE, byte_burst=BYTE_BURST)
    await env.configure(policers)
    generator = random.Random(15)
    others = [module for module in range(c.N_MODULES) if module not in (POLICED_PACKETS, POLICED_BYTES)]

    # Ten frames a period, one of each policed module
    lanes = [[] for _ in range(N_PORTS)]
    for period in range(POLICER_PERIODS):
        for slot in range(10):
            if slot == 0:
                frame = (tagged_frame(POLICED_PACKETS, 60, generator), f"{POLICED_PACKETS}:policed")
            elif slot == 5:
                frame = (tagged_frame(POLICED_BYTES, POLICED_BYTES_SIZE, generator), f"{POLICED_BYTES}:policed")
            else:
                module = generator.choice(others)
                frame = (tagged_frame(module, generator.choice(OTHER_SIZES), generator), f"{module}:other")
            lanes[(slot + period) % N_PORTS].append(frame)
    await offer_on_ports(env, lanes)
    await env.finish()
    env.report_outcomes()

    # Offered rate of each port, from its first beats
    frames = env.rx_done
    rates = []
    for port in range(N_PORTS):
        mine = [frame for frame in frames if frame.port == port]
        bits = sum((len(frame.data) + c.FCS_BYTES + c.WIRE_OVERHEAD_BYTES) * 8 for frame in mine[:-1])
        rates.append(bits / ((mine[-1].beats[0] - mine[0].beats[0]) * 2.5))
    env.log.info("offered %.1f Gb/s (per port %s), %d frames", sum(rates), " ".join(f"{rate:.1f}" for rate in rates), len(frames))
    assert min(rates) >= 49.5, f"ports offered {rates} Gb/s"

    # Admitted cost of each policed module against the token-bucket bound
    outputs = env.outputs()
    for module, rate, burst, unit in (
        (POLICED_PACKETS, PACKET_RATE, PACKET_BURST, "packets"),
        (POLICED_BYTES, BYTE_RATE, BYTE_BURST, "bytes"),
    ):
        policed = [frame for frame in frames if frame.note == f"{module}:policed"]
        checks = sorted(model_beats(frame)[-1] + c.SHORT_REQUEST_DELAY for frame in policed)
        span = checks[-1] - checks[0] + 1
        longest = max(later - earlier for earlier, later in zip(checks, checks[1:]))
        packets = [data for (owner, _), sent in outputs.items() if owner == module for data in sent]
        admitted = len(packets) if unit == "packets" else sum(len(data) for data in packets)
        offered_cost = len(policed) if unit == "packets" else sum(len(frame.data) for frame in policed)
        low = rate * span / 65536
        high = low + burst
        ports = per_port(policed, lambda note: True)
        env.log.info(
            "module %d: frames per port %s, longest gap %d cycles, offered %s, admitted %s, bucket rate %s, bound %.1f "
            "to %.1f %s, admitted %d",
            module,
            ports,
            longest,
            rate_text(offered_cost, span, unit),
            rate_text(admitted, span, unit),
            rate_text(rate / 65536 * span, span, unit),
            low,
            high,
            unit,
            admitted,
        )
        assert all(ports), f"module {module}: policed frames per port {ports}"
        assert offered_cost > high, f"module {module} was not offered more than its bucket allows"
        assert low <= admitted <= high, f"module {module} admitted {admitted} {unit}, bound {low:.1f} to {high:.1f}"

    # No other module loses a packet
    for module in others:
        sent = sum(frame.note == f"{module}:other" for frame in frames)
        seen = sum(len(packets) for (owner, _), packets in outputs.items() if owner == module)
        assert seen == sent, f"module {module}: {sent} frames sent, {seen} delivered"
    env.log.info("frames of %d other modules all delivered", len(others))


@cocotb.test()
async def drop_mode_around_reload(dut):
    """Drop mode on, a full reload of one module and drop mode off, with every module at 50 Gb/s on each port."""
    await drop_mode_reload_sequence(await SwitchEnv.create(dut), SwitchPorts())


@cocotb.test()
async def parser_double_bit_error(dut):
    """Double-bit errors in a transition row and then a state row of one module's parse program, traffic on four ports."""
    await parser_double_bit_sequence(await SwitchEnv.create(dut), SwitchPorts())


@cocotb.test()
async def stateful_word_double_bit_error(dut):
    """A double-bit error in one word of a flow counter's packet array, traffic on four ports."""
    await stateful_double_bit_sequence(await SwitchEnv.create(dut), SwitchPorts())


@cocotb.test()
async def vlan_map_double_bit_error(dut):
    """Frames whose VID reads a VLAN map row with a double-bit error, on four ports, are counted as ECC drops of the operator module."""
    await vlan_map_double_bit_sequence(await SwitchEnv.create(dut), SwitchPorts())
