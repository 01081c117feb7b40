import random

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from common_util import start
from cycle_watchdog import watched


@cocotb.test()
@watched(3_010)
async def order_under_backpressure(dut):
    rng = random.Random(7)
    dut.in_valid.value = 0
    dut.out_ready.value = 0
    dut.in_data.value = 0
    await start(dut)
    sent = []
    received = []
    next_value = 0
    for cycle in range(3000):
        await FallingEdge(dut.clk)
        rate = 0.9 if (cycle // 300) % 2 else 0.3
        dut.in_valid.value = int(rng.random() < 0.8)
        dut.in_data.value = next_value & 0xFF
        dut.out_ready.value = int(rng.random() < rate)
        await Timer(1, unit="ns")
        if int(dut.in_valid.value) and int(dut.in_ready.value):
            sent.append(next_value & 0xFF)
            next_value += 1
        if int(dut.out_valid.value) and int(dut.out_ready.value):
            received.append(int(dut.out_data.value))
        await RisingEdge(dut.clk)
    assert len(received) > 1000
    assert received == sent[: len(received)]
    assert len(sent) - len(received) <= 2
