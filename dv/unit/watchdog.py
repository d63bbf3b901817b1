"""Cycle watchdog shared by the unit testbenches."""

import cocotb
from cocotb.triggers import RisingEdge


class CycleLimitError(AssertionError):
    """Raised when a test runs past its cycle budget."""


async def count_cycles(clock, budget):
    for _ in range(budget):
        await RisingEdge(clock)
    raise CycleLimitError(f"test still running after {budget} clock cycles")


def start(clock, budget):
    """Fail the running test once clock has seen budget rising edges."""
    return cocotb.start_soon(count_cycles(clock, budget))
