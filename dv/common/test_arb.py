import random

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from common_util import start
from cycle_watchdog import watched


@cocotb.test()
@watched(4_010)
async def round_robin_order(dut):
    rng = random.Random(3)
    count = int(dut.N.value)
    dut.request.value = 0
    dut.advance.value = 0
    await start(dut)
    pointer = 0
    served = [0] * count
    for cycle in range(4000):
        await FallingEdge(dut.clk)
        request = rng.getrandbits(count) if cycle % 500 < 400 else (1 << count) - 1
        advance = int(rng.random() < 0.7)
        dut.request.value = request
        dut.advance.value = advance
        await Timer(1, unit="ns")
        expected = None
        for offset in range(count):
            index = (pointer + offset) % count
            if request >> index & 1:
                expected = index
                break
        assert int(dut.grant_valid.value) == int(expected is not None)
        if expected is not None:
            assert int(dut.grant_index.value) == expected
            assert int(dut.grant.value) == 1 << expected
            if advance:
                pointer = (expected + 1) % count
                served[expected] += 1
        await RisingEdge(dut.clk)
    assert min(served) > 100
