"""NIC top-level reset probe"""

import fnmatch
import os
import random
from dataclasses import dataclass

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

from dv.cfg import cfg_model as regs
from dv.model import egress_programs as ep
from dv.model.image import ImageBuilder, source, vliw_row, word_number
from dv.model.mns_model import constants as c
from dv.model.mns_model import scrub
from dv.model.mns_model.egress_pass import PROCESSED
from dv.model.mns_model.records import Record
from dv.model.programs import ETH, IPV4, PassThrough, build_image, parse_graph, write_parse_graph
from dv.model.traffic import stats_frame
from dv.top.fast_axis import reader
from dv.top.port_set import PortSet
from dv.top.reset_tb import ResetWatch, pulse_reset
from dv.top.top_env import NicEnv
from dv.top.top_tb import tagged_frame


# Placements to run, as fnmatch patterns of "activity:length:offset", and
# patterns after "!" to leave out, comma separated. Unset runs every one.
SELECT_VARIABLE = "MNS_RESET_PROBE"

RESET_LENGTHS = (1, 2, 3)

# Modules that carry traffic, the operator module among them
PROBE_MODULES = tuple(sorted({0, 1, c.N_TENANTS // 2, c.N_TENANTS - 1, c.OPERATOR_MODULE}))
STATS_MODULE = 1
COMMITTED_MODULE = 0
DROPPED_MODULES = (0, c.OPERATOR_MODULE)

# Egress counter of the stats module. The stats index is taken into H0 from the
# IPv4 step and the value into W0 from the Ethernet step, which fits the
# two-step parser and single containers of the reduced sizes.
STATS_STAGE = 1
STATS_ENTRY = 0
STATS_OFFSET = 0
STATS_WORDS = 8
COUNTER_EXTRACTS = {ETH: (("W0", 50),), IPV4: (("H0", 30),)}

TRAFFIC_SIZES = (60, 64, 100, 128, 129, 200, 256, 600, 1500)
RECOVERY_FRAMES = 40
# Frames of every module held after the sweep until the host posts credits
CREDIT_HOLD_CYCLES = 400
SWEEP_POLL_CYCLES = 100
SWEEP_TIMEOUT_CYCLES = 8000
# INIT_DONE is set, and the readies of the NIC build rise, from cycle 4,099
# after the reset (Interface, Clock and reset)
INIT_DONE_CYCLE = 4099
FIRST_RESPONSE_CYCLES = 40
SETTLE_CYCLES = 20
# Most cycles a register read takes, queued behind no other
STATE_READ_CYCLES = 7

AXIL_WATCHED = ("axil_awready", "axil_wready", "axil_arready", "axil_bvalid", "axil_rvalid")

# Reset values of the register map. STATUS reads INIT_DONE once the sweep is done.
RESET_VALUES = {offset: reset for _, offset, _, reset, _ in regs.REGISTERS if reset is not None}
RESET_VALUES[c.REG_STATUS] = 0
RESET_VALUES.update({offset: 0 for offset in regs.SCRUB_COUNTERS})
REGISTER_NAMES = {offset: name for name, offset, *_ in regs.REGISTERS}

MALFORMED_WORD = (6 << 60) | 1
IRQ_ALL = regs.IRQ_ALL
REG_SCRUB_EGRESS_SELECT = regs.REG_SCRUB_EGRESS_SELECT
SCRUB_EGRESS_STATEFUL = 9
SCRUB_EGRESS_SEGMENT = 5


def register_name(address: int) -> str:
    if address >= 0x1000:
        module, index = divmod(address - 0x1000, 0x100)
        return f"counter {index // 8} of module {module} ({'high' if index % 8 else 'low'} word)"
    for base, name in ((0x100, "SCRUB_CORRECTED"), (0x140, "SCRUB_UNCORRECTABLE"), (0x180, "SCRUB_EGRESS_CORRECTED"), (0x1C0, "SCRUB_EGRESS_UNCORRECTABLE")):
        if base <= address < base + 0x40:
            return f"{name}({(address - base) // 4})"
    return REGISTER_NAMES.get(address, f"{address:#06x}")


def selected(label: str) -> bool:
    items = [item.strip() for item in os.environ.get(SELECT_VARIABLE, "").split(",") if item.strip()]
    chosen = [item for item in items if not item.startswith("!")]
    left_out = [item[1:] for item in items if item.startswith("!")]
    if any(fnmatch.fnmatchcase(label, pattern) for pattern in left_out):
        return False
    return not chosen or any(fnmatch.fnmatchcase(label, pattern) for pattern in chosen)


def counter_low(module: int, index: int = c.COUNTER_RX_PACKETS) -> int:
    return c.counter_address(module, index)


def probe_frame(generator: random.Random, module: int | None = None):
    module = generator.choice(PROBE_MODULES) if module is None else module
    if module == STATS_MODULE:
        frame = stats_frame(100 + module, generator.randrange(4), generator.randrange(STATS_WORDS), generator.randrange(1, 1 << 16), size=generator.choice((60, 100)))
        return frame, f"{module}:stats"
    return tagged_frame(module, generator.choice(TRAFFIC_SIZES), generator), f"{module}:traffic"


class NicProbeBuild:
    """What the probe asks of the NIC build."""

    name = "NIC"
    env_class = NicEnv
    credits = True
    watched = ("rx_tready", "mgmt_tready", "credit_tready", *AXIL_WATCHED, "tx_tvalid")
    first_ready = {"rx_tready": INIT_DONE_CYCLE, "mgmt_tready": INIT_DONE_CYCLE, "credit_tready": INIT_DONE_CYCLE + 1}

    def ports(self):
        return PortSet()

    def sinks(self, env) -> list:
        return [env.tx]

    def classify(self, builder: ImageBuilder, modules):
        builder.classify_modules(modules)

    def forward(self, module: int, stage: int, bank: int = 0):
        return PassThrough(module, stage, bank)


def egress_counter(builder: ImageBuilder, module: int):
    """Array 0 adds the stats value to the word at the stats index and returns the new word in place of the value."""
    egress = builder.egress_view()
    write_parse_graph(egress, module, 0, *parse_graph(COUNTER_EXTRACTS, tagged=module < c.N_TENANTS))
    add = {"op": "add", "operand": source("W0"), "dst_en": 1, "dst": 0, "return_new": 1}
    row = vliw_row({}, (add, None))
    ep.match_all(egress, STATS_STAGE, module, STATS_ENTRY, row, sf0_offset=STATS_OFFSET, sf0_range=STATS_WORDS, sf0_container=word_number("H0"))
    builder.egress_enable(module, 0)


def recovery_image(build) -> ImageBuilder:
    """Pass-through programs of the probe modules, and an egress counter whose words show in the stats module's frames."""
    builder = ImageBuilder()
    build.classify(builder, PROBE_MODULES)
    build_image([build.forward(module, module % c.N_STAGES) for module in PROBE_MODULES], builder)
    egress_counter(builder, STATS_MODULE)
    return builder


class ReleaseWatch:
    """o_irq and the stream readies in every cycle after a reset, while armed.

    Each is read once the inputs of the cycle have settled. The falling edge
    at which i_rst_n rises is cycle 0, the first cycle after the reset.
    """

    def __init__(self, env, readies):
        self.env = env
        self.readies = {name: reader(getattr(env.dut, name)) for name in readies}
        self.arm()
        self.disarm()
        cocotb.start_soon(self.run())

    def arm(self):
        self.waiting, self.armed = True, False
        self.release = None
        self.irq_high = []
        self.rises = {}

    def disarm(self):
        self.waiting, self.armed = False, False

    async def run(self):
        reset_n, irq = reader(self.env.dut.rst_n), reader(self.env.dut.irq)
        while True:
            await FallingEdge(self.env.dut.clk)
            await ReadOnly()
            if not reset_n():
                self.armed = self.armed or self.waiting
                continue
            if not self.armed:
                continue
            if self.release is None:
                self.release = self.env.cycle
            cycle = self.env.cycle - self.release
            if irq():
                self.irq_high.append(cycle)
            for name, read in self.readies.items():
                if name not in self.rises and read():
                    self.rises[name] = cycle


class ResetProbe:
    """Resets of 1 to 3 cycles placed at chosen offsets of one activity, each followed by checks of the reset state and of traffic.

    Each placement sets its activity up on a swept block with the recovery
    image loaded, waits for its offset from the cycle the activity names as
    its start, and pulses the reset. The packets before the reset are not
    checked, because the reset cuts them. After it come a read and a write
    in the first cycle, every register read against its reset value during
    and after the sweep, the counters of the probe modules, the cell audit,
    frames dropped as unclassified before the image is loaded again, no
    packet without host credit, and checked traffic of every probe module.
    """

    def __init__(self, env, build, name: str, activity):
        self.env = env
        self.build = build
        self.name = name
        self.activity = activity
        self.ports = build.ports()
        self.tasks = []
        self.generator = random.Random(name)
        self.image = recovery_image(build)
        self.watch = ResetWatch(env, build.watched)
        self.release_watch = ReleaseWatch(env, build.first_ready)
        self.label = ""
        self.release = 0

    def error(self, message: str):
        self.env.error(f"{self.label}: {message}")

    def spawn(self, coroutine):
        task = cocotb.start_soon(coroutine)
        self.tasks.append(task)
        return task

    async def run(self):
        env, activity = self.env, self.activity
        await env.start()
        await self.restore()
        placements = activity.placements()
        ran = 0
        for index, (length, offset) in enumerate(placements):
            self.label = f"{self.name}:{length}:{offset}"
            if not selected(self.label):
                continue
            ran += 1
            self.generator = random.Random(self.label)
            errors = len(env.errors)
            env.log.info("cycle %d: placement %s, %d of %d", env.cycle, self.label, index + 1, len(placements))

            # Set the activity up and reset at its offset
            env.check_tx = False
            env.follow_launches = False
            origin = await activity.begin(self)
            records = len(env.mgmt_headers)
            self.spawn(self.log_state(origin + offset))
            await env.wait_until(origin + offset)
            for task in self.tasks:
                task.cancel()
            self.tasks.clear()
            env.log.info(
                "cycle %d: %d-cycle reset at offset %d of %s, %d records accepted since its start, %d frames and %d records waiting to be sent",
                env.cycle,
                length,
                offset,
                self.name,
                len(env.mgmt_headers) - records,
                sum(source.count() for source in env.receive_sources()),
                env.mgmt.count(),
            )
            self.release_watch.arm()
            await pulse_reset(env, length, self.watch, flush=True)
            self.release = env.cycle
            env.drop_mode_pending.clear()
            await self.first_cycle_access(activity.first_reads[index % len(activity.first_reads)])
            env.check_tx = True
            env.follow_launches = True
            for sink in self.build.sinks(env):
                sink.clear_pause_generator()
                sink.pause = False

            # Check the reset state, then traffic
            for cycle, edge, reset_length, name in self.watch.high:
                self.error(f"{name} high in cycle {edge + 1} of the {reset_length}-cycle reset")
            self.watch.high.clear()
            await self.check_reset_state()
            await self.carry_traffic()
            self.check_release()
            env.log.info("cycle %d: placement %s done, %d errors", env.cycle, self.label, len(env.errors) - errors)
        env.log.info("%s: %d placements run", self.name, ran)
        assert ran, f"no placement of {self.name} matches {SELECT_VARIABLE}={os.environ.get(SELECT_VARIABLE)!r}"
        env.report_outcomes()
        env.assert_clean()

    def check_release(self):
        """o_irq low throughout, and each ready first high in the cycle that the specification gives."""
        watch = self.release_watch
        watch.disarm()
        if watch.irq_high:
            self.error(f"o_irq high in {len(watch.irq_high)} cycles after the reset, from cycle {watch.irq_high[0]} on, with IRQ_ENABLE at its reset value")
        self.env.log.info("%s: readies first high in cycles %s after the reset", self.label, watch.rises)
        if watch.rises != self.build.first_ready:
            self.error(f"readies first high in cycles {watch.rises} after the reset, expected {self.build.first_ready}")

    async def log_state(self, reset_cycle: int):
        """Log the activity's registers a few cycles before the reset, where the offset leaves time for the reads."""
        env = self.env
        reads = self.activity.state_reads
        start = reset_cycle - STATE_READ_CYCLES * len(reads)
        if not reads or start < env.cycle:
            return
        await env.wait_until(start)
        values = []
        for address in reads:
            values.append(f"{register_name(address)} {await env.read(address):#x}")
        env.log.info("cycle %d: %s", env.cycle, ", ".join(values))

    async def restore(self):
        """Load the recovery image and give the probe modules their credits."""
        await self.env.configure(self.image)
        await self.ports.post_credits(self.env, PROBE_MODULES)

    async def first_cycle_access(self, address: int):
        """A read of address and a write of CONTROL with its reset value, presented for the first cycle after the reset.

        The stream models of the AXI4-Lite master restart at the release and
        drop their valid once the handshake has been seen. Their response
        sinks take the two answers, which no command of the master waits for.
        """
        env, dut = self.env, self.env.dut
        expected = 0 if address >= 0x1000 else RESET_VALUES[address]
        dut.axil_araddr.value = address
        dut.axil_arprot.value = 0
        dut.axil_arvalid.value = 1
        dut.axil_awaddr.value = c.REG_CONTROL
        dut.axil_awprot.value = 0
        dut.axil_awvalid.value = 1
        dut.axil_wdata.value = 0
        dut.axil_wstrb.value = 0xF
        dut.axil_wvalid.value = 1
        await ReadOnly()
        ready = {name: int(getattr(dut, f"axil_{name}ready").value) for name in ("ar", "aw", "w")}
        await FallingEdge(dut.clk)
        dut.axil_arvalid.value = 0
        dut.axil_awvalid.value = 0
        dut.axil_wvalid.value = 0
        if not all(ready.values()):
            self.error(f"AXI4-Lite readies {ready} in the first cycle after the reset")
            return

        # Collect every answer for a while, so that a stale one shows as a second
        await ClockCycles(dut.clk, FIRST_RESPONSE_CYCLES)
        reads = [env.axil.read_if.r_channel.recv_nowait() for _ in range(env.axil.read_if.r_channel.count())]
        writes = [env.axil.write_if.b_channel.recv_nowait() for _ in range(env.axil.write_if.b_channel.count())]
        answers = [(int(read.rdata), int(read.rresp)) for read in reads]
        env.log.info("first-cycle read of %s answered %s, write of CONTROL answered %s", register_name(address), answers, [int(write.bresp) for write in writes])
        if answers != [(expected, 0)]:
            self.error(f"the read of {register_name(address)} accepted in the first cycle after the reset answered {answers}, expected [({expected:#x}, 0)]")
        if [int(write.bresp) for write in writes] != [0]:
            self.error(f"the write of CONTROL accepted in the first cycle after the reset answered {[int(write.bresp) for write in writes]}")

    async def compare_registers(self, when: str):
        env = self.env
        for address, reset in RESET_VALUES.items():
            seen = await env.read(address)
            expected = c.STATUS_INIT_DONE if address == c.REG_STATUS and when == "after the sweep" else reset
            if address == c.REG_STATUS and when == "during the sweep":
                expected = c.STATUS_INIT_DONE if env.cycle - self.release > INIT_DONE_CYCLE else 0
            if seen != expected:
                self.error(f"{register_name(address)} reads {seen:#x} {when}, reset value {expected:#x}")

    async def check_reset_state(self):
        env = self.env

        # Read every register during the sweep and after it
        await self.compare_registers("during the sweep")
        for module in PROBE_MODULES:
            seen = await env.read_counter(module, c.COUNTER_RX_PACKETS)
            if seen:
                self.error(f"received packets of module {module} read {seen} during the sweep")
        for _ in range(0, SWEEP_TIMEOUT_CYCLES, SWEEP_POLL_CYCLES):
            if await env.read(c.REG_STATUS) & c.STATUS_INIT_DONE:
                break
            await ClockCycles(env.dut.clk, SWEEP_POLL_CYCLES)
        else:
            raise AssertionError(f"{self.label}: STATUS.INIT_DONE not set {SWEEP_TIMEOUT_CYCLES} cycles after the reset")
        await self.compare_registers("after the sweep")

        # Check every counter of the probe modules and the cells
        for module in PROBE_MODULES:
            for index in range(c.N_ALL_COUNTERS):
                seen = await env.read_counter(module, index)
                if seen:
                    self.error(f"counter {index} of module {module} reads {seen} after the sweep")
        free = await env.read(c.REG_BUFFER_FREE)
        reserved = await env.read(c.REG_BUFFER_RESERVED)
        held = await env.read(c.REG_BUFFER_HELD)
        if (free, reserved, held) != (c.N_CELLS, 0, 0):
            self.error(f"cells after the sweep: free {free}, reserved {reserved}, held {held}, expected {c.N_CELLS}, 0, 0")

    async def carry_traffic(self):
        env, ports = self.env, self.ports
        checked = len(env.tx_checked)

        # Send a frame of every module to the swept tables, which classify none
        await ports.offer_list(env, [probe_frame(self.generator, module) for module in PROBE_MODULES])
        await ClockCycles(env.dut.clk, SETTLE_CYCLES)
        await env.configure(self.image)

        # Hold a frame of every module until the host posts credits again
        if self.build.credits:
            before = env.tx_count
            await ports.offer_list(env, [probe_frame(self.generator, module) for module in PROBE_MODULES])
            await ClockCycles(env.dut.clk, CREDIT_HOLD_CYCLES)
            if env.tx_count != before:
                self.error(f"{env.tx_count - before} packets left before any credit was posted after the reset")
        await ports.post_credits(env, PROBE_MODULES)

        # Send checked traffic of every module and drain it
        await ports.offer_list(env, [probe_frame(self.generator) for _ in range(RECOVERY_FRAMES)])
        await env.drain()
        await env.check_counters(PROBE_MODULES)
        await env.audit_cells()
        counted = sum(1 for outcome, _ in env.tx_checked[checked:] if outcome.module == STATS_MODULE and outcome.egress is not None and outcome.egress.treatment == PROCESSED)
        env.log.info("%s: %d packets checked after the reset, %d of them through the egress counter", self.label, len(env.tx_checked) - checked, counted)
        if not counted:
            self.error("no packet of the stats module went through its egress counter after the reset")

    # Activity helpers
    def traffic(self, load: float = 1.0):
        generator = self.generator

        def choose(index):
            if generator.random() >= load:
                return None, None
            return probe_frame(generator)

        self.spawn(self.ports.offer(self.env, choose).run())

    def send_records(self, builder: ImageBuilder):
        self.spawn(self.env.configure(builder, wait=False))

    def send_words(self, words):
        self.spawn(self.env.configure_words(words, wait=False))

    async def header_cycle(self, first: int, opcode: int) -> int:
        """Cycle in which the first header of opcode after header number first is accepted."""
        env = self.env
        for _ in range(SWEEP_TIMEOUT_CYCLES):
            for cycle, word in env.mgmt_headers[first:]:
                if word >> 60 == opcode:
                    return cycle
            await FallingEdge(env.dut.clk)
        raise AssertionError(f"{self.label}: no record of opcode {opcode} accepted")

    async def inject(self, builder: ImageBuilder, double: bool):
        """Write the last record of builder with one or two bits of its code word flipped."""
        record = builder.records[-1]
        kind = c.ERR_INJECT_DOUBLE if double else c.ERR_INJECT_SINGLE
        await self.env.write(c.REG_ERR_INJECT, record.resource | record.stage << 8 | record.egress << 11 | kind | c.ERR_INJECT_ARM)
        self.env.model.arm_injection(record.resource, record.stage, single=not double, double=double, egress=bool(record.egress))
        await self.env.configure(builder)


# Activities, each returning the cycle its offsets count from
async def traffic(probe: ResetProbe) -> int:
    probe.traffic()
    return probe.env.cycle


async def transmit_backpressure(probe: ResetProbe) -> int:
    """Outputs held for two cycles in three, so that the queues and the landing buffer fill."""
    for sink in probe.build.sinks(probe.env):
        sink.set_pause_generator(iter(lambda: probe.generator.random() < 0.67, None))
    probe.traffic()
    return probe.env.cycle


async def host_credits(probe: ResetProbe) -> int:
    """Credit returns of one to three descriptors to every probe queue, one a cycle, under traffic."""
    env = probe.env
    probe.traffic()
    for _ in range(400):
        env.credit_source.send_nowait(env.credit_frame(probe.generator.choice(PROBE_MODULES), probe.generator.randrange(1, 4)))
    return env.cycle


async def commit(probe: ResetProbe) -> int:
    """A commit of a module with its packets in the pipeline, counted from the commit record."""
    env = probe.env
    probe.traffic()
    builder = ImageBuilder()
    build_image([probe.build.forward(COMMITTED_MODULE, COMMITTED_MODULE % c.N_STAGES, bank=1)], builder)
    builder.commit(COMMITTED_MODULE)
    first = len(env.mgmt_headers)
    probe.send_records(builder)
    return await probe.header_cycle(first, c.OP_COMMIT)


async def drop_mode(probe: ResetProbe) -> int:
    """Drop mode on for two modules under traffic, and off again 200 cycles later."""
    env = probe.env
    probe.traffic()
    on, off = ImageBuilder(), ImageBuilder()
    for module in DROPPED_MODULES:
        on.drop_mode(module, True)
        off.drop_mode(module, False)
    first = len(env.mgmt_headers)
    probe.send_records(on)
    origin = await probe.header_cycle(first, c.OP_DROP_ON)

    async def later():
        await ClockCycles(env.dut.clk, 200)
        await env.configure(off, wait=False)

    probe.spawn(later())
    return origin


async def sync_records(probe: ResetProbe) -> int:
    """Sync records between ingress and egress stateful writes."""
    env = probe.env
    probe.traffic(0.3)
    builder = ImageBuilder()
    for index in range(24):
        builder.sync()
        builder.stateful_word(index % c.N_STAGES, index % 2, index, index + 1)
        builder.egress_view().stateful_word(STATS_STAGE, index % 2, STATS_OFFSET + index % STATS_WORDS, index + 1, module=STATS_MODULE)
        builder.sync()
    first = len(env.mgmt_headers)
    probe.send_records(builder)
    return await probe.header_cycle(first, c.OP_SYNC)


def every_ingress_write(builder: ImageBuilder, generator: random.Random):
    """One write of every ingress resource, in rows that fit every size."""
    module = generator.choice(PROBE_MODULES)
    stage = generator.randrange(c.N_STAGES)
    builder.vlan_map(generator.randrange(4096), module, valid=False)
    builder.vni_map(generator.randrange(c.VNI_ENTRIES), 77, module, valid=False)
    builder.port_default(3, module, valid=False)
    builder.module_enable(c.N_TENANTS - 1)
    builder.reserved_port(4789, enable=False)
    builder.policer(module)
    builder.buffer_quota(module, c.QUOTA_RESET_CELLS)
    builder.dwrr_quantum(module, c.QUANTUM_RESET)
    builder.parse_state(module, 1, generator.randrange(c.N_PARSE_STATES), 0)
    builder.parse_transition(module, 1, generator.randrange(c.N_PARSE_TRANSITIONS), 0)
    builder.key_extract(stage, module, 1)
    builder.key_mask(stage, module, 1, 0)
    builder.segment(stage, module, 1)
    builder.vliw(stage, module, 1, generator.randrange(16), 0)
    builder.exact_bucket(stage, 1, generator.randrange(c.EXACT_BUCKETS), [None] * c.EXACT_SLOTS)
    builder.stash(stage, generator.randrange(c.STASH_ENTRIES), module, 0, valid=False)
    builder.ternary(stage, generator.randrange(c.TERNARY_ENTRIES), module, 0, 0, valid=False)
    builder.action(stage, generator.randrange(c.ACTION_ROWS), 0)
    builder.stateful_word(stage, generator.randrange(2), generator.randrange(c.STATEFUL_WORDS), generator.randrange(1 << 32))
    builder.deparse(module, 1)


def every_egress_write(builder: ImageBuilder, generator: random.Random):
    """One write of every egress resource, the stats module's words among them."""
    egress = builder.egress_view()
    sizes = c.EGRESS_SIZES
    module = generator.choice(PROBE_MODULES)
    stage = generator.randrange(c.N_EGRESS_STAGES)
    egress.parse_state(module, 1, generator.randrange(c.N_PARSE_STATES), 0)
    egress.parse_transition(module, 1, generator.randrange(c.N_PARSE_TRANSITIONS), 0)
    egress.key_extract(stage, module, 1)
    egress.key_mask(stage, module, 1, 0)
    egress.segment(stage, module, 1)
    egress.vliw(stage, module, 1, generator.randrange(16), 0)
    egress.exact_bucket(stage, 1, generator.randrange(sizes.exact_buckets), [None] * c.EXACT_SLOTS)
    egress.stash(stage, generator.randrange(sizes.stash_entries), module, 0, valid=False)
    egress.ternary(stage, sizes.ternary_entries - 1, module, 0, 0, valid=False)
    egress.action(stage, generator.randrange(sizes.action_rows), 0)
    egress.deparse(module, 1)
    builder.egress_enable(module, 1, False)
    for _ in range(3):
        egress.stateful_word(STATS_STAGE, generator.randrange(2), STATS_OFFSET + generator.randrange(STATS_WORDS), generator.randrange(1 << 32), module=STATS_MODULE)


async def record_burst(probe: ResetProbe) -> int:
    """Writes of every ingress resource, a malformed record, drop mode on and off, a commit and a sync, back to back.

    The commit comes after the last write, which it waits for.
    """
    env = probe.env
    probe.traffic(0.5)
    builder = ImageBuilder()
    every_ingress_write(builder, probe.generator)
    words = builder.words() + [(MALFORMED_WORD, True, True)]
    control = ImageBuilder()
    control.drop_mode(DROPPED_MODULES[0], True)
    control.drop_mode(DROPPED_MODULES[0], False)
    build_image([probe.build.forward(COMMITTED_MODULE, COMMITTED_MODULE % c.N_STAGES, bank=1)], control)
    control.commit(COMMITTED_MODULE)
    control.sync()
    first = len(env.mgmt_headers)
    probe.send_words(words + control.words())
    return await probe.header_cycle(first, c.OP_WRITE)


async def egress_writes(probe: ResetProbe) -> int:
    """Writes of every egress resource and egress stateful writes, with stats frames updating the same words."""
    env = probe.env
    generator = probe.generator

    def choose(index):
        return probe_frame(generator, STATS_MODULE) if generator.random() < 0.5 else probe_frame(generator)

    probe.spawn(probe.ports.offer(env, choose).run())
    builder = ImageBuilder()
    for _ in range(4):
        every_egress_write(builder, generator)
    first = len(env.mgmt_headers)
    probe.send_records(builder)
    return await probe.header_cycle(first, c.OP_WRITE)


async def register_access(probe: ResetProbe) -> int:
    """Reads and writes back to back on the AXI4-Lite port, every RW register written away from its reset value."""
    env = probe.env
    generator = probe.generator

    # Clear the causes first, so that IRQ_ENABLE written to all ones leaves o_irq low
    await env.write(c.REG_IRQ_STATUS, IRQ_ALL)
    probe.traffic(0.3)
    writes = [
        (c.REG_CONTROL, regs.CONTROL_MGMT_PAUSE),
        (c.REG_BANK_HOLD_LIMIT, 0x123),
        (scrub.REG_SCRUB_INTERVAL, 0x55),
        (scrub.REG_SCRUB_SELECT, 0x3),
        (scrub.REG_SCRUB_ROW_LIMIT, 0x7),
        (REG_SCRUB_EGRESS_SELECT, 0x2),
        (c.REG_IRQ_ENABLE, IRQ_ALL),
        (c.REG_ERR_INJECT, c.ERR_INJECT_ARM | c.ERR_INJECT_SINGLE | c.RES_DEPARSE),
        (c.REG_IRQ_STATUS, IRQ_ALL),
        (0x0070, 1),
    ]
    reads = [c.REG_ID, c.REG_STATUS, counter_low(PROBE_MODULES[0]), counter_low(PROBE_MODULES[0]) + 4, c.REG_BANK_HOLD_LIMIT, 0x0074, c.REG_SYNC_COUNT]

    async def writer():
        while True:
            address, value = generator.choice(writes)
            await env.axil.write(address, value.to_bytes(4, "little"))

    async def reader():
        while True:
            await env.axil.read(generator.choice(reads), 4)

    probe.spawn(writer())
    probe.spawn(reader())
    return env.cycle


def single_bit_writes(generator: random.Random):
    """Writes to rows of every ingress class within rows 0 to 7 of stage 0, none of them read by the probe traffic."""
    builders = []
    for build in (
        lambda b: b.vlan_map(5, 0, valid=False),
        lambda b: b.parse_state(0, 1, 1, 0),
        lambda b: b.deparse(1, 1),
        lambda b: b.key_extract(0, 2, 1),
        lambda b: b.key_mask(0, 1, 1, 0),
        lambda b: b.segment(0, 2, 1),
        lambda b: b.vliw(0, 0, 0, 7, 0),
        lambda b: b.exact_bucket(0, 0, 6, [None] * c.EXACT_SLOTS),
        lambda b: b.action(0, 3, 0),
        lambda b: b.stateful_word(0, 0, 2, generator.randrange(1 << 32)),
        lambda b: b.egress_view().stateful_word(STATS_STAGE, 0, STATS_OFFSET + 3, 5, module=STATS_MODULE),
    ):
        builder = ImageBuilder()
        build(builder)
        builders.append(builder)
    return builders


async def start_scrubber(env, select: int, egress_select: int, row_limit: int):
    await env.write(scrub.REG_SCRUB_INTERVAL, scrub.INTERVAL_MIN)
    await env.write(scrub.REG_SCRUB_SELECT, select)
    await env.write(REG_SCRUB_EGRESS_SELECT, egress_select)
    await env.write(scrub.REG_SCRUB_ROW_LIMIT, row_limit)
    await env.write(scrub.REG_SCRUB_CONTROL, scrub.SCRUB_ENABLE)


async def scrub_passes(probe: ResetProbe) -> int:
    """Scrub passes over rows with single-bit and double-bit errors, with error injection armed at the reset."""
    env = probe.env
    for builder in single_bit_writes(probe.generator):
        await probe.inject(builder, double=False)
    for build in (lambda b: b.stateful_word(0, 1, 5, 9), lambda b: b.vlan_map(6, 0, valid=False)):
        builder = ImageBuilder()
        build(builder)
        await probe.inject(builder, double=True)
    await env.write(c.REG_ERR_INJECT, c.ERR_INJECT_ARM | c.ERR_INJECT_DOUBLE | c.RES_VNI_MAP)
    probe.traffic(0.2)
    egress = 1 << SCRUB_EGRESS_STATEFUL | 1 << SCRUB_EGRESS_SEGMENT | 1 << (16 + STATS_STAGE)
    await start_scrubber(env, scrub.select_value(range(scrub.N_CLASSES), [0]), egress, 7)
    return env.cycle


async def counter_reads(probe: ResetProbe) -> int:
    """Counter low and high words read back to back under traffic."""
    env = probe.env
    probe.traffic()

    async def reads():
        while True:
            for module in PROBE_MODULES:
                for index in (c.COUNTER_RX_PACKETS, c.COUNTER_TX_BYTES, 3 + c.DROP_UNCLASSIFIED):
                    await env.read_counter(module, index)

    probe.spawn(reads())
    return env.cycle


async def raise_every_cause(probe: ResetProbe, enable: int) -> int:
    """Every interrupt cause raised: a commit, a double-bit and a single-bit error found by a short scrub pass, a malformed record, a sync and the pass end."""
    env = probe.env
    await env.write(c.REG_IRQ_ENABLE, enable)
    for row, double in ((2, False), (3, True)):
        builder = ImageBuilder()
        builder.vlan_map(row, 0, valid=False)
        await probe.inject(builder, double)
    probe.traffic(0.5)
    builder = ImageBuilder()
    build_image([probe.build.forward(COMMITTED_MODULE, COMMITTED_MODULE % c.N_STAGES, bank=1)], builder)
    builder.commit(COMMITTED_MODULE)
    probe.send_words(builder.words() + [(MALFORMED_WORD, True, True)] + Record(c.OP_SYNC).words())
    await start_scrubber(env, scrub.select_value([scrub.VLAN_MAP], []), 0, 3)
    return env.cycle


async def interrupts_raised(probe: ResetProbe) -> int:
    return await raise_every_cause(probe, 0)


async def interrupts_enabled(probe: ResetProbe) -> int:
    return await raise_every_cause(probe, IRQ_ALL)


async def writes_after_commit(probe: ResetProbe) -> int:
    """VLAN map writes back to back to a module on bank 1, counted from the first of them."""
    env = probe.env
    probe.traffic(0.5)
    builder = ImageBuilder()
    builder.commit(COMMITTED_MODULE)
    await env.configure(builder)
    builder = ImageBuilder()
    for index in range(300):
        builder.vlan_map(1000 + index, COMMITTED_MODULE, valid=False)
    first = len(env.mgmt_headers)
    probe.send_records(builder)
    return await probe.header_cycle(first, c.OP_WRITE)


@dataclass
class Activity:
    """An activity, its offsets and the registers read in the first cycle after a reset and logged just before it.

    Every offset gets resets of 1 to 3 cycles. The dense offsets, a run of
    neighbouring cycles, get one-cycle resets only.
    """

    begin: object
    offsets: tuple
    dense: range
    first_reads: tuple
    state_reads: tuple = ()

    def placements(self) -> list:
        placements = [(length, offset) for offset in self.offsets for length in RESET_LENGTHS]
        return placements + [(1, offset) for offset in self.dense if offset not in self.offsets]


ACTIVITIES = {
    "traffic": Activity(
        traffic,
        offsets=(40, 151, 302, 303, 704),
        dense=range(400, 416),
        first_reads=(counter_low(PROBE_MODULES[0]), counter_low(STATS_MODULE) + 4, c.REG_ACTIVE_BANK_LO),
        state_reads=(c.REG_BUFFER_HELD,),
    ),
    "transmit_backpressure": Activity(
        transmit_backpressure,
        offsets=(300, 901, 1502),
        dense=range(1200, 1210),
        first_reads=(counter_low(PROBE_MODULES[-1], c.COUNTER_TX_PACKETS), c.REG_STATUS),
        state_reads=(c.REG_BUFFER_HELD,),
    ),
    "host_credits": Activity(
        host_credits,
        offsets=(5, 6, 7, 150),
        dense=range(20, 30),
        first_reads=(counter_low(PROBE_MODULES[0], c.COUNTER_TX_PACKETS), c.REG_STATUS),
        state_reads=(c.REG_BUFFER_HELD,),
    ),
    "commit": Activity(
        commit,
        offsets=(0, 1, 2, 50, 106, 150, 200, 250, 300),
        dense=range(152, 200, 3),
        first_reads=(c.REG_ACTIVE_BANK_LO, c.REG_COMMIT_PENDING_LO, c.REG_COMMIT_DONE_LO, c.REG_STATUS),
        state_reads=(c.REG_ACTIVE_BANK_LO, c.REG_COMMIT_PENDING_LO, c.REG_COMMIT_DONE_LO),
    ),
    "drop_mode": Activity(
        drop_mode,
        offsets=(1, 30, 120, 260, 420),
        dense=range(200, 260, 4),
        first_reads=(c.REG_DROP_MODE_LO, c.REG_DROP_MODE_HI, c.REG_STATUS),
        state_reads=(c.REG_DROP_MODE_LO, c.REG_DROP_MODE_HI, c.REG_STATUS),
    ),
    "sync_records": Activity(
        sync_records,
        offsets=(3, 20, 111, 250),
        dense=range(4, 16),
        first_reads=(c.REG_SYNC_COUNT, c.REG_STATUS, c.REG_IRQ_STATUS),
        state_reads=(c.REG_SYNC_COUNT, c.REG_STATUS),
    ),
    "record_burst": Activity(
        record_burst,
        offsets=(1, 2, 9, 33, 71, 120),
        dense=range(3, 15),
        first_reads=(
            c.REG_MGMT_ERROR_COUNT,
            c.REG_MGMT_ERROR_CAUSE,
            c.REG_SYNC_COUNT,
            c.REG_DROP_MODE_LO,
            c.REG_ACTIVE_BANK_LO,
            c.REG_COMMIT_PENDING_LO,
        ),
        state_reads=(c.REG_MGMT_ERROR_COUNT, c.REG_ACTIVE_BANK_LO, c.REG_STATUS),
    ),
    "egress_writes": Activity(
        egress_writes,
        offsets=(1, 5, 40, 90, 200),
        dense=range(6, 18),
        first_reads=(c.REG_STATUS, c.REG_SYNC_COUNT, counter_low(STATS_MODULE, c.COUNTER_TX_PACKETS)),
        state_reads=(c.REG_STATUS,),
    ),
    "register_access": Activity(
        register_access,
        offsets=(3, 4, 5, 6, 7, 40),
        dense=range(8, 20),
        first_reads=(
            c.REG_BANK_HOLD_LIMIT,
            scrub.REG_SCRUB_INTERVAL,
            c.REG_CONTROL,
            c.REG_IRQ_ENABLE,
            c.REG_ERR_INJECT,
            scrub.REG_SCRUB_ROW_LIMIT,
        ),
    ),
    "scrub_passes": Activity(
        scrub_passes,
        offsets=(16, 17, 300, 1201, 2900, 4000, 5600, 7200),
        dense=range(301, 313),
        first_reads=(
            scrub.REG_SCRUB_CONTROL,
            scrub.REG_SCRUB_STATUS,
            scrub.REG_SCRUB_PASS_COUNT,
            scrub.REG_SCRUB_LAST,
            c.REG_ECC_CORRECTED,
            c.REG_ECC_DOUBLE_LO,
            c.REG_ECC_LOG,
            c.REG_ERR_INJECT,
        ),
        state_reads=(scrub.REG_SCRUB_STATUS, scrub.REG_SCRUB_PASS_COUNT, scrub.REG_SCRUB_PASS_CYCLES, c.REG_ECC_CORRECTED),
    ),
    "counter_reads": Activity(
        counter_reads,
        offsets=(2, 3, 4, 5, 6, 77),
        dense=range(7, 19),
        first_reads=(counter_low(PROBE_MODULES[0]) + 4, counter_low(PROBE_MODULES[0])),
    ),
    "interrupts_raised": Activity(
        interrupts_raised,
        offsets=(5, 40, 100, 400),
        dense=range(41, 53),
        first_reads=(c.REG_IRQ_STATUS, c.REG_COMMIT_DONE_LO, c.REG_ECC_DOUBLE_LO, c.REG_ECC_CORRECTED, c.REG_MGMT_ERROR_COUNT),
        state_reads=(c.REG_IRQ_STATUS,),
    ),
    "interrupts_enabled": Activity(
        interrupts_enabled,
        offsets=(5, 40, 100, 400),
        dense=range(41, 53),
        first_reads=(c.REG_IRQ_STATUS, c.REG_IRQ_ENABLE, c.REG_COMMIT_DONE_LO, c.REG_ECC_DOUBLE_LO),
        state_reads=(c.REG_IRQ_STATUS,),
    ),
    "writes_after_commit": Activity(
        writes_after_commit,
        offsets=(40, 80, 81, 82, 200),
        dense=range(83, 95),
        first_reads=(c.REG_ACTIVE_BANK_LO, c.REG_COMMIT_DONE_LO, c.REG_STATUS),
        state_reads=(c.REG_ACTIVE_BANK_LO, c.REG_STATUS),
    ),
}


async def probe_activity(build, dut, name: str):
    env = await build.env_class.create(dut)
    await ResetProbe(env, build, name, ACTIVITIES[name]).run()


@cocotb.test()
async def probe_traffic(dut):
    """Resets of 1 to 3 cycles under line-rate traffic of five modules."""
    await probe_activity(NicProbeBuild(), dut, "traffic")


@cocotb.test()
async def probe_transmit_backpressure(dut):
    """Resets of 1 to 3 cycles with the host holding tready low two cycles in three under traffic."""
    await probe_activity(NicProbeBuild(), dut, "transmit_backpressure")


@cocotb.test()
async def probe_host_credits(dut):
    """Resets of 1 to 3 cycles among credit returns of one a cycle under traffic."""
    await probe_activity(NicProbeBuild(), dut, "host_credits")


@cocotb.test()
async def probe_commit(dut):
    """Resets of 1 to 3 cycles around a commit pending and done, with the module's packets in the pipeline."""
    await probe_activity(NicProbeBuild(), dut, "commit")


@cocotb.test()
async def probe_drop_mode(dut):
    """Resets of 1 to 3 cycles in the drain after drop mode on, in drop mode and after drop mode off."""
    await probe_activity(NicProbeBuild(), dut, "drop_mode")


@cocotb.test()
async def probe_sync_records(dut):
    """Resets of 1 to 3 cycles among sync records and stateful writes of both pipelines."""
    await probe_activity(NicProbeBuild(), dut, "sync_records")


@cocotb.test()
async def probe_record_burst(dut):
    """Resets of 1 to 3 cycles in a burst of records of every type."""
    await probe_activity(NicProbeBuild(), dut, "record_burst")


@cocotb.test()
async def probe_egress_writes(dut):
    """Resets of 1 to 3 cycles among egress configuration and stateful writes, with the stateful words updated by traffic."""
    await probe_activity(NicProbeBuild(), dut, "egress_writes")


@cocotb.test()
async def probe_register_access(dut):
    """Resets of 1 to 3 cycles with AXI4-Lite reads and writes in flight."""
    await probe_activity(NicProbeBuild(), dut, "register_access")


@cocotb.test()
async def probe_scrub_passes(dut):
    """Resets of 1 to 3 cycles in scrub passes over single-bit and double-bit errors."""
    await probe_activity(NicProbeBuild(), dut, "scrub_passes")


@cocotb.test()
async def probe_counter_reads(dut):
    """Resets of 1 to 3 cycles with counter reads in flight under traffic."""
    await probe_activity(NicProbeBuild(), dut, "counter_reads")


@cocotb.test()
async def probe_interrupts_raised(dut):
    """Resets of 1 to 3 cycles with every interrupt cause raised and none enabled."""
    await probe_activity(NicProbeBuild(), dut, "interrupts_raised")


@cocotb.test()
async def probe_interrupts_enabled(dut):
    """Resets of 1 to 3 cycles with every interrupt cause raised and enabled."""
    await probe_activity(NicProbeBuild(), dut, "interrupts_enabled")


@cocotb.test()
async def probe_writes_after_commit(dut):
    """Resets of 1 to 3 cycles among configuration writes to a module on bank 1."""
    await probe_activity(NicProbeBuild(), dut, "writes_after_commit")
