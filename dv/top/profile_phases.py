"""Phase timing of NIC top-level tests"""

import time

STARTED = time.process_time()

import cocotb  # noqa: E402

from dv.top import top_tb  # noqa: E402
from dv.top.top_env import NicEnv  # noqa: E402

IMPORTED = time.process_time()


class PhaseClock:
    """CPU seconds of the whole simulator process and simulated cycles at each phase boundary."""

    def __init__(self):
        self.marks = [("model construction, random initial state and Python start-up", STARTED, 0)]
        self.marks.append(("testbench imports", IMPORTED, 0))
        self.env = None

    def mark(self, phase: str):
        cycle = self.env.cycle if self.env else 0
        self.marks.append((phase, time.process_time(), cycle))

    def report(self, log):
        log.info("phase | CPU seconds | cycles | CPU ms per cycle")
        previous_cpu, previous_cycle = 0.0, 0
        for phase, cpu, cycle in self.marks:
            seconds, cycles = cpu - previous_cpu, cycle - previous_cycle
            per_cycle = f"{1000 * seconds / cycles:.3f}" if cycles else "-"
            log.info("phase %s | %.2f | %d | %s", phase, seconds, cycles, per_cycle)
            previous_cpu, previous_cycle = cpu, cycle
        log.info("phase total | %.2f | %d |", previous_cpu, previous_cycle)


CLOCK = PhaseClock()


def timed(method, before: str, after: str):
    """Mark a phase boundary at the call and at the return of an environment method."""

    async def wrapper(self, *args, **kwargs):
        CLOCK.mark(before)
        result = await method(self, *args, **kwargs)
        CLOCK.mark(after)
        return result

    return wrapper


# Wrap the environment's phases
original_create = NicEnv.create.__func__


async def create(cls, dut, *args, **kwargs):
    CLOCK.mark("cocotb start to first test")
    env = await original_create(cls, dut, *args, **kwargs)
    CLOCK.env = env
    CLOCK.mark("environment and first cycles")
    return env


NicEnv.create = classmethod(create)
NicEnv.start = timed(NicEnv.start, "between phases", "reset and init sweep")
NicEnv.load_image = timed(NicEnv.load_image, "between phases", "image load")


def phased(test):
    async def run(dut):
        try:
            await test.func(dut)
        finally:
            CLOCK.mark("test after the image load")
            CLOCK.report(dut._log)

    run.__name__ = run.__qualname__ = test.func.__name__
    run.__doc__ = test.func.__doc__
    return cocotb.test()(run)


# Run the chosen tests unchanged under the phase clock
latency = phased(top_tb.latency)
random_traffic = phased(top_tb.random_traffic)
