"""NIC top-level reset tests"""

import itertools
import random
from pathlib import Path

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge
from cocotbext.axi import AxiStreamFrame

from dv.model.image import ImageBuilder
from dv.model.mns_model import constants as c
from dv.model.mns_model.records import Record
from dv.model.programs import PassThrough, build_image
from dv.top.fast_axis import StartBitSink, reader
from dv.top.port_set import PortSet
from dv.top.top_env import NicEnv, SentFrame, frame_tuser, record_frame
from dv.top.top_tb import IMAGE_DIR, pass_through_image, tagged_frame

# Tests that fail on a known design fault, each with its reason
KNOWN_FAILURES = {}

RESET_LENGTHS = (1, 2, 3, 4, 5)
SYNC_WORDS = Record(c.OP_SYNC).words()
SETTLE_CYCLES = 200

# Streams held through the reset, and the queue of the held credit
READIES = ("rx_tready", "mgmt_tready", "credit_tready")
VALIDS = ("rx_tvalid", "mgmt_tvalid", "credit_tvalid")
HELD_QUEUE = 5
HELD_BYTES = 60
CREDIT_WAIT_CYCLES = 400

# Traffic around the short resets, long enough for frames to fill the parser
TRAFFIC_CYCLES = 600
TRAFFIC_SIZES = (60, 64, 100, 128, 129, 200, 256)
FINAL_FRAMES = 300

# A transmit packet cut by a reset: (beats sent before the reset, delay, reset cycles, module sending
# after it). The first reset edge comes delay + 1 cycles after the edge that takes the last beat, so a
# delay of two puts it on a cycle with tready high.
CUT_MODULE = 0
CUT_BYTES = 1500 if c.LAYOUT_SMALL else 9000
CUT_CASES = (
    (3, 0, 1, 1),
    (4, 2, 2, 0),
    (5, 1, 3, 1),
    (6, 2, 4, 0),
    (7, 0, 5, 1),
    (8, 2, 1, 0),
    (9, 1, 2, 1),
    (10, 2, 5, 0),
)
AFTER_SIZES = (60, 61, 129, 200, 257, 333, 460)
# Pauses of the receiver, which holds tready high one cycle in three
RECEIVER_PAUSES = (True, True, False)

# One-cycle resets with the interrupt raised and with writes in flight, on a module of every size
RESET_MODULE = 1
AFTER_FRAMES = 100
VLAN_WRITES = 300
VLAN_WRITE_FIRST = 200
WRITES_BEFORE_RESET_CYCLES = 80
FIRST_READ_WAIT_CYCLES = 32


class ResetWatch:
    """Outputs that must be low in every cycle with i_rst_n low.

    Each is read after both clock edges of such a cycle, once the inputs of
    the cycle have settled, so the value that the next rising edge takes is
    never missed. The inputs named as offered must be high at the start of
    every reset, so that a ready seen high there would take a transfer.
    """

    def __init__(self, env: NicEnv, names, offered=()):
        self.env = env
        self.outputs = {name: reader(getattr(env.dut, name)) for name in names}
        self.inputs = {name: reader(getattr(env.dut, name)) for name in offered}
        self.high = []
        self.unoffered = set()

    def sample(self, edge: int, length: int, start: bool = False):
        for name, read in self.outputs.items():
            if read():
                self.high.append((self.env.cycle, edge, length, name))
        if start:
            self.unoffered.update(name for name, read in self.inputs.items() if not read())

    def failures(self, label: str) -> list:
        """One line per output and reset length, and a summary in the log either way."""
        cycles = {}
        for _, edge, length, name in self.high:
            cycles.setdefault((name, length), set()).add(edge + 1)
        self.env.log.info("%s high with i_rst_n low, by (output, reset length): reset cycles %s", label, cycles or "none")
        lines = [f"{name} high in cycles {sorted(edges)} of a {length}-cycle reset" for (name, length), edges in sorted(cycles.items())]
        if self.unoffered:
            lines.append(f"{sorted(self.unoffered)} not offered at the start of a reset")
        return lines


async def pulse_reset(env: NicEnv, cycles: int, watch: ResetWatch | None = None, flush: bool = False):
    """Hold i_rst_n low for exactly cycles rising edges, checking the watched outputs while it is low.

    i_rst_n falls just after a rising edge, so the monitor, which samples at
    the falling edge, already counts a transfer at the first reset edge as
    one in reset. It rises at a falling edge, as in NicEnv.reset, so the
    monitor and the switch slot count see the release where they expect it.
    flush drops every frame, record and credit not yet sent. Transfers seen
    in reset are kept for the final check.
    """
    dut = env.dut
    await RisingEdge(dut.clk)
    dut.rst_n.value = 0
    if flush:
        for source in env.input_sources():
            source.clear()
    for edge in range(cycles + 1):
        await ReadOnly()
        if watch is not None:
            watch.sample(min(edge, cycles - 1), cycles, start=edge == 0)
        await FallingEdge(dut.clk)
        if edge == cycles:
            break
        await ReadOnly()
        if watch is not None:
            watch.sample(edge, cycles)
        await RisingEdge(dut.clk)

    # Forget the traffic that the reset cut
    accepted = dict(env.accepted_in_reset)
    env.model.reset()
    env.launches.clear()
    env.board.forget()
    env.frames.clear()
    env.clear_traffic()
    env.clear_first_transfers()
    env.accepted_in_reset = accepted
    dut.rst_n.value = 1


def check_held(env: NicEnv, names, length: int):
    """Each held transfer taken once, in the first ready cycle after the sweep."""
    for name in names:
        first_ready, accepted_at = env.first_ready[name], env.first_accept[name]
        env.log.info("%d-cycle reset, %s: first ready in cycle %s, first transfer in cycle %s", length, name, first_ready, accepted_at)
        if accepted_at is None or accepted_at != first_ready:
            env.error(f"{name}: the transfer held through a {length}-cycle reset was not taken in the first ready cycle after it")


class HeldHostEnv(NicEnv):
    """NIC environment whose stream models hold their state through the block's reset."""

    source_reset = False


@cocotb.test()
async def readies_low_in_reset(dut):
    """Every ready low in every cycle with i_rst_n low, for resets of 1 to 5 cycles, with a frame, a record and a credit offered."""
    env = await HeldHostEnv.create(dut)
    await env.start()
    watch = ResetWatch(env, READIES, VALIDS)
    generator = random.Random(31)
    for length in RESET_LENGTHS:
        # Offer a frame, a sync record and a credit from the cycle before the reset
        await FallingEdge(dut.clk)
        frame = tagged_frame(HELD_QUEUE, HELD_BYTES, generator)
        env.rx.send_nowait(AxiStreamFrame(frame, tuser=frame_tuser(len(frame))))
        env.mgmt.send_nowait(record_frame(SYNC_WORDS))
        env.credit_source.send_nowait(env.credit_frame(HELD_QUEUE, 1))
        await pulse_reset(env, length, watch)
        dut._log.info("cycle %d: released after %d cycles of reset with every stream offering a transfer", env.cycle, length)

        # The held transfers belong to the run after the reset
        env.sent.append(SentFrame(frame, note="held"))
        env.model.load_words(SYNC_WORDS)
        await env.wait_init()
        await ClockCycles(dut.clk, SETTLE_CYCLES)
        check_held(env, ("rx", "mgmt", "credit"), length)
        sync_count = await env.read(c.REG_SYNC_COUNT)
        if sync_count != 1:
            env.error(f"SYNC_COUNT {sync_count} after the sync record held through a {length}-cycle reset")
    for line in watch.failures("readies"):
        env.error(line)
    env.assert_clean()

    # The credit held through the last reset lets exactly one packet of its queue leave
    builder = ImageBuilder()
    builder.vlan_map(100 + HELD_QUEUE, HELD_QUEUE)
    builder.module_enable(HELD_QUEUE)
    build_image([PassThrough(HELD_QUEUE, 0)], builder)
    await env.configure(builder)
    for _ in range(2):
        await env.send(tagged_frame(HELD_QUEUE, HELD_BYTES, generator), note="after")
    await ClockCycles(dut.clk, CREDIT_WAIT_CYCLES)
    assert len(env.tx_checked) == 1, f"{len(env.tx_checked)} packets left on the one credit held through the reset"
    await env.post_credits(HELD_QUEUE, 1)
    await env.finish()
    env.report_outcomes()


def reset_image() -> Path:
    """Every module passes its frames through, in a file of its own for each size."""
    name = "reset_pass_through_small.img" if c.LAYOUT_SMALL else "reset_pass_through.img"
    return pass_through_image(IMAGE_DIR / name)


async def short_resets_sequence(env: NicEnv, ports: PortSet, image: Path):
    """Resets of 1 to 5 cycles with frames in the pipeline, then traffic after the sweep checked against the model."""
    dut = env.dut
    await env.start()
    generator = random.Random(33)

    def choose(index):
        module = generator.randrange(c.N_MODULES)
        return tagged_frame(module, generator.choice(TRAFFIC_SIZES), generator), f"{module}:traffic"

    for length in RESET_LENGTHS:
        await ports.load_image(env, image)
        await ports.post_credits(env)
        traffic = cocotb.start_soon(ports.offer(env, choose).run())
        await ClockCycles(dut.clk, TRAFFIC_CYCLES)

        # Reset with frames in every part of the pipeline
        traffic.cancel()
        checked = len(env.tx_checked)
        env.check_tx = False
        await pulse_reset(env, length, flush=True)
        env.check_tx = True
        dut._log.info("cycle %d: %d-cycle reset under traffic, %d packets checked before it", env.cycle, length, checked)
        await env.wait_init()

    # Traffic after the last reset, checked to the end
    await ports.load_image(env, image)
    await ports.post_credits(env)
    await ports.offer(env, choose, FINAL_FRAMES).run()
    await env.finish()
    env.report_outcomes()


@cocotb.test()
async def short_resets_under_traffic(dut):
    """Resets of 1 to 5 cycles in the middle of line-rate traffic, each followed by the sweep, then checked traffic."""
    await short_resets_sequence(await NicEnv.create(dut), PortSet(), reset_image())


class CutReceiverEnv(NicEnv):
    """NIC environment whose receiver is not reset with the block and discards a cut packet at the next start beat."""

    sink_reset = False
    tx_sink_class = StartBitSink


def pass_through_module(module: int) -> ImageBuilder:
    builder = ImageBuilder()
    builder.classify_modules([module])
    build_image([PassThrough(module, module % c.N_STAGES)], builder)
    return builder


async def until_beat(env: NicEnv, stream: str, beats: int):
    """Return in the cycle whose rising edge takes the given beat of the stream, counted from now."""
    valid, ready = reader(getattr(env.dut, f"{stream}_tvalid")), reader(getattr(env.dut, f"{stream}_tready"))
    taken = 0
    while taken < beats:
        await FallingEdge(env.dut.clk)
        await ReadOnly()
        taken += valid() and ready()


async def cut_packet_sequence(env: NicEnv, ports: PortSet, program, sink, stream: str, valids):
    """Resets after a few beats of a long packet, each followed by one packet of a module on the same output.

    program(module) gives the records that send the module's frames to the
    output, sink is the receiver of that output and stream the prefix of its
    signals, and valids names the tvalid outputs that must be low in reset.
    """
    dut = env.dut
    await env.start()
    generator = random.Random(35)
    sink.set_pause_generator(itertools.cycle(RECEIVER_PAUSES))
    watch = ResetWatch(env, valids)
    for beats, delay, length, after in CUT_CASES:
        # Reset after some beats of the long packet
        await env.configure(program(CUT_MODULE))
        await ports.post_credits(env, [CUT_MODULE])
        await ports.send(env, tagged_frame(CUT_MODULE, CUT_BYTES, generator), note="cut")
        await until_beat(env, stream, beats)
        if delay:
            await ClockCycles(dut.clk, delay)
        env.check_tx = False
        await pulse_reset(env, length, watch)
        env.check_tx = True
        await env.wait_init()

        # The next packet on the output arrives alone and intact
        await env.configure(program(after))
        await ports.post_credits(env, [after])
        checked, discarded = len(env.tx_checked), len(sink.discarded)
        await ports.send(env, tagged_frame(after, generator.choice(AFTER_SIZES), generator), note="after")
        await env.drain()
        dut._log.info(
            "reset of %d cycles after %d beats of module %d: the receiver dropped held packets of %s beats, then took %d packets of module %d",
            length,
            beats,
            CUT_MODULE,
            sink.discarded[discarded:],
            len(env.tx_checked) - checked,
            after,
        )
        if sink.discarded[discarded:] != [beats]:
            env.error(f"the receiver dropped held packets of {sink.discarded[discarded:]} beats, {beats} beats were sent before a {length}-cycle reset")
        if len(env.tx_checked) != checked + 1:
            env.error(f"{len(env.tx_checked) - checked} packets checked after a {length}-cycle reset, one was sent")
    for line in watch.failures("tvalid"):
        env.error(line)
    await env.finish()
    env.report_outcomes()


@cocotb.test()
async def reset_cuts_transmit_packet(dut):
    """Resets of 1 to 5 cycles after 3 to 10 beats of a 9,000-byte packet, with a receiver that is not reset."""
    env = await CutReceiverEnv.create(dut)
    await cut_packet_sequence(env, PortSet(), pass_through_module, env.tx, "tx", ["tx_tvalid"])


class LevelWatch:
    """Cycles in which an output reads high, sampled once per cycle after the falling edge."""

    def __init__(self, env: NicEnv, name: str):
        self.env = env
        self.read = reader(getattr(env.dut, name))
        self.high = []
        self.task = None

    def start(self):
        self.task = cocotb.start_soon(self.run())

    def stop(self):
        self.task.cancel()

    async def run(self):
        clock = self.env.dut.clk
        while True:
            await ReadOnly()
            if self.read():
                self.high.append(self.env.cycle)
            await FallingEdge(clock)


async def read_first_cycle(env: NicEnv, address: int) -> tuple[int, int]:
    """Offer a register read in the cycle that pulse_reset releases i_rst_n in, and return (data, resp).

    The AXI4-Lite master drives a read only in the cycle after it queues
    one, so the address is driven by hand and the response is taken from
    the master's own read sink. The master's address source drops arvalid
    after the edge that takes it.
    """
    dut = env.dut
    r_channel = env.axil.read_if.r_channel
    async with env.register_lock:
        dut.axil_araddr.value = address
        dut.axil_arprot.value = 0
        dut.axil_arvalid.value = 1
        await ReadOnly()
        offered_at = env.cycle
        ready = bool(dut.axil_arready.value)
        await FallingEdge(dut.clk)
        dut.axil_arvalid.value = 0
        if not ready:
            env.error(f"arready low in cycle {offered_at}, the first cycle after a one-cycle reset")
        for _ in range(FIRST_READ_WAIT_CYCLES):
            if not r_channel.empty():
                break
            await FallingEdge(dut.clk)
        else:
            raise AssertionError(f"no response {FIRST_READ_WAIT_CYCLES} cycles after a read offered in the first cycle after reset")
        response = r_channel.recv_nowait()
    env.log.info("cycle %d: read of %#06x accepted in the first cycle after the reset", offered_at, address)
    return int(response.rdata), int(response.rresp)


async def traffic_after_reset(env: NicEnv, ports: PortSet, program, module: int, generator: random.Random):
    """Program the module again after the sweep, send frames of it and run the final checks.

    Only the counters of the module and of the operator module are read,
    which keeps the run within a few thousand cycles after the sweep.
    """
    checked = len(env.tx_checked)
    await env.configure(program(module))
    await ports.post_credits(env, [module])
    frames = [(tagged_frame(module, generator.choice(TRAFFIC_SIZES), generator), "after") for _ in range(AFTER_FRAMES)]
    await ports.offer_list(env, frames)
    await env.finish(modules=(module, c.OPERATOR_MODULE))
    env.report_outcomes()
    delivered = len(env.tx_checked) - checked
    env.log.info("%d packets of module %d checked after the reset", delivered, module)
    assert delivered == AFTER_FRAMES, f"{delivered} packets left after the reset, {AFTER_FRAMES} were sent"


async def irq_reset_sequence(env: NicEnv, ports: PortSet, program):
    """A one-cycle reset with the sync cause raised and enabled and frames of one module in flight."""
    dut = env.dut
    module = RESET_MODULE
    await env.start()
    generator = random.Random(37)

    # Program the module and clear the causes of the load
    await env.configure(program(module))
    await ports.post_credits(env, [module])
    await env.write(c.REG_IRQ_STATUS, await env.read(c.REG_IRQ_STATUS))
    await env.write(c.REG_IRQ_ENABLE, c.IRQ_SYNC)
    status = await env.read(c.REG_IRQ_STATUS)
    if status or dut.irq.value:
        env.error(f"IRQ_STATUS {status:#x} and o_irq {dut.irq.value} after the causes were cleared")

    # Raise the sync cause
    await env.sync()
    status = await env.read(c.REG_IRQ_STATUS)
    if status != c.IRQ_SYNC or not dut.irq.value:
        env.error(f"IRQ_STATUS {status:#x} and o_irq {dut.irq.value} after a sync with the sync cause enabled")

    # Send frames of the module, then reset for one cycle with them in flight
    def choose(index):
        return tagged_frame(module, generator.choice(TRAFFIC_SIZES), generator), "traffic"

    traffic = cocotb.start_soon(ports.offer(env, choose).run())
    await ClockCycles(dut.clk, TRAFFIC_CYCLES)
    traffic.cancel()
    checked = len(env.tx_checked)
    if not checked or not dut.irq.value:
        env.error(f"{checked} packets left and o_irq is {dut.irq.value} before the reset")
    env.check_tx = False
    await pulse_reset(env, 1, flush=True)
    env.check_tx = True
    watch = LevelWatch(env, "irq")
    watch.start()
    dut._log.info("cycle %d: one-cycle reset with o_irq high, %d packets checked before it", env.cycle, checked)

    # Read the causes and enables after the sweep
    await env.wait_init()
    status = await env.read(c.REG_IRQ_STATUS)
    enable = await env.read(c.REG_IRQ_ENABLE)
    dut._log.info("after the sweep: IRQ_STATUS %#x, IRQ_ENABLE %#x", status, enable)
    if status or enable:
        env.error(f"IRQ_STATUS {status:#x} and IRQ_ENABLE {enable:#x} after the sweep, both reset to zero")

    # Send frames again, with the sync cause of the reload left disabled
    await traffic_after_reset(env, ports, program, module, generator)
    watch.stop()
    dut._log.info("o_irq high in %d cycles from the first cycle after the reset to the end", len(watch.high))
    assert not watch.high, f"o_irq high in cycles {watch.high[0]} to {watch.high[-1]} ({len(watch.high)} cycles) after the reset"


async def writes_reset_sequence(env: NicEnv, ports: PortSet, program):
    """A one-cycle reset with a module on bank 1 and VLAN map writes issued every second cycle."""
    dut = env.dut
    module = RESET_MODULE
    await env.start()
    generator = random.Random(38)

    # Program the module and flip it to bank 1
    await env.configure(program(module))
    commit = ImageBuilder()
    commit.commit(module)
    await env.configure(commit)
    bank = await env.read(c.REG_ACTIVE_BANK_LO)
    if bank != 1 << module:
        env.error(f"ACTIVE_BANK_LO {bank:#x} after the commit of module {module}")

    # Queue the writes, each a header and one data word, and reset while they are issued
    writes = ImageBuilder()
    for index in range(VLAN_WRITES):
        writes.vlan_map(VLAN_WRITE_FIRST + index, module)
    headers = len(env.mgmt_headers)
    for record in writes.records:
        env.mgmt.send_nowait(record_frame(record.words()))
    while len(env.mgmt_headers) == headers:
        await FallingEdge(dut.clk)
    await ClockCycles(dut.clk, WRITES_BEFORE_RESET_CYCLES)
    taken = len(env.mgmt_headers) - headers
    if not 0 < taken < VLAN_WRITES:
        env.error(f"{taken} of {VLAN_WRITES} writes taken before the reset, which must cut them")
    await pulse_reset(env, 1, flush=True)
    data, response = await read_first_cycle(env, c.REG_ACTIVE_BANK_LO)
    dut._log.info("one-cycle reset after %d writes taken: ACTIVE_BANK_LO reads %#x in the first cycle after it", taken, data)
    if (data, response) != (0, 0):
        env.error(f"ACTIVE_BANK_LO read in the first cycle after the reset returned {data:#x} with response {response}")

    # Check that every module is on bank 0 after the sweep, and send frames again
    await env.wait_init()
    banks = (await env.read(c.REG_ACTIVE_BANK_LO), await env.read(c.REG_ACTIVE_BANK_HI))
    if banks != (0, 0):
        env.error(f"ACTIVE_BANK_LO and ACTIVE_BANK_HI read {banks[0]:#x} and {banks[1]:#x} after the sweep")
    await traffic_after_reset(env, ports, program, module, generator)


@cocotb.test()
async def one_cycle_reset_with_irq_raised(dut):
    """A one-cycle reset with o_irq high on the sync cause and frames of module 1 in flight."""
    await irq_reset_sequence(await NicEnv.create(dut), PortSet(), pass_through_module)


@cocotb.test()
async def one_cycle_reset_during_writes(dut):
    """A one-cycle reset 80 cycles into 300 back-to-back VLAN map writes, with module 1 on bank 1."""
    await writes_reset_sequence(await NicEnv.create(dut), PortSet(), pass_through_module)
