import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer

from common_util import start
from cycle_watchdog import watched


async def traffic(dut, cycles, reference, in_rate, out_rate, rng):
    depth = int(dut.Depth.value)
    next_value = 0
    seen = 0
    for _ in range(cycles):
        await FallingEdge(dut.clk)
        dut.in_valid.value = int(rng.random() < in_rate)
        dut.in_data.value = next_value & 0xFF
        dut.out_ready.value = int(rng.random() < out_rate)
        await Timer(1, unit="ns")
        assert int(dut.count.value) == len(reference)
        assert int(dut.in_ready.value) == int(len(reference) < depth)
        assert int(dut.out_valid.value) == int(len(reference) > 0)
        push = int(dut.in_valid.value) and int(dut.in_ready.value)
        pop = int(dut.out_valid.value) and int(dut.out_ready.value)
        if pop:
            assert int(dut.out_data.value) == reference.pop(0)
            seen += 1
        if push:
            reference.append(next_value & 0xFF)
            next_value += 1
        await RisingEdge(dut.clk)
    return seen


@cocotb.test()
@watched(1_610)
async def order_and_flags(dut):
    rng = random.Random(11)
    dut.in_valid.value = 0
    dut.out_ready.value = 0
    dut.in_data.value = 0
    await start(dut)
    reference = []
    seen = 0
    for in_rate, out_rate in [(0.9, 0.2), (0.2, 0.9), (0.6, 0.6), (1.0, 1.0)]:
        seen += await traffic(dut, 400, reference, in_rate, out_rate, rng)
    assert seen > 500


@cocotb.test()
@watched(260)
async def reset_mid_traffic(dut):
    rng = random.Random(5)
    dut.in_valid.value = 0
    dut.out_ready.value = 0
    dut.in_data.value = 0
    await start(dut)
    reference = []
    await traffic(dut, 50, reference, 0.9, 0.1, rng)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    dut.in_valid.value = 0
    dut.out_ready.value = 0
    await Timer(1, unit="ns")
    assert int(dut.in_ready.value) == 0
    assert int(dut.out_valid.value) == 0
    await ClockCycles(dut.clk, 2)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)
    reference = []
    await traffic(dut, 200, reference, 0.7, 0.5, rng)
