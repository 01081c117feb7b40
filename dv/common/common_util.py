import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge


async def start(dut, reset="rst_n", cycles=3):
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start(start_high=False))
    getattr(dut, reset).value = 0
    await ClockCycles(dut.clk, cycles)
    getattr(dut, reset).value = 1
    await RisingEdge(dut.clk)
