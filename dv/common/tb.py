"""Clock, reset and parameter helpers for cocotb testbenches."""

import json
import os

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

CLOCK_PERIOD_PS = 2500


def parameter(name: str, default: int | None = None) -> int:
    """A toplevel parameter as passed to run_unit, or its default."""
    values = json.loads(os.environ.get("MNS_PARAMETERS", "{}"))
    if name in values:
        return int(values[name])
    if default is None:
        raise KeyError(f"parameter {name} was not passed to the build")
    return default


def start_clock(clock) -> None:
    cocotb.start_soon(Clock(clock, CLOCK_PERIOD_PS, unit="ps").start())


async def reset(clock, reset_n, cycles: int = 4) -> None:
    """Hold the active-low reset for some cycles and release it after a falling edge."""
    reset_n.value = 0
    await ClockCycles(clock, cycles)
    await FallingEdge(clock)
    reset_n.value = 1


def value(handle) -> int:
    return int(handle.value)
