import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer

from cycle_watchdog import watched


@cocotb.test()
@watched(10)
async def release_after_two_edges(dut):
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start(start_high=False))
    dut.rst_n_async.value = 0
    await ClockCycles(dut.clk, 3)
    assert int(dut.rst_n.value) == 0
    await Timer(3, unit="ns")
    dut.rst_n_async.value = 1
    await RisingEdge(dut.clk)
    await Timer(1, unit="ns")
    assert int(dut.rst_n.value) == 0
    await RisingEdge(dut.clk)
    await Timer(1, unit="ns")
    assert int(dut.rst_n.value) == 1
    await Timer(2, unit="ns")
    dut.rst_n_async.value = 0
    await Timer(1, unit="ns")
    assert int(dut.rst_n.value) == 0
