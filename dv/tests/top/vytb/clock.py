import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles
from cocotb.utils import get_sim_time

PERIOD_PS = 2772


def start_clock(clk):
    cocotb.start_soon(Clock(clk, PERIOD_PS, unit="ps").start())


def cycle():
    """Number of the current clock cycle (rising edges since time 0)."""
    return int(get_sim_time(unit="ps")) // PERIOD_PS


async def watchdog(clk, cycles, what="test"):
    """Fail the test when it runs past a cycle budget."""
    await ClockCycles(clk, cycles)
    raise AssertionError(f"{what} did not finish within {cycles} cycles")
