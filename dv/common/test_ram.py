import random

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from common_util import start
from cycle_watchdog import watched


@cocotb.test()
@watched(3_010)
async def read_after_write(dut):
    rng = random.Random(9)
    depth = int(dut.Depth.value)
    width = int(dut.Width.value)
    dual = hasattr(dut, "raddr")
    if dual:
        dut.re.value = 0
    else:
        dut.en.value = 0
    dut.we.value = 0
    await start_clock(dut)
    memory = {}
    pending = None
    for cycle in range(3000):
        await FallingEdge(dut.clk)
        if pending is not None:
            assert int(dut.rdata.value) == pending
            pending = None
        address = rng.randrange(depth)
        data = rng.getrandbits(width)
        write = rng.random() < 0.5
        if dual:
            read_address = rng.choice([address, rng.randrange(depth)])
            dut.we.value = int(write)
            dut.waddr.value = address
            dut.wdata.value = data
            dut.re.value = 1
            dut.raddr.value = read_address
            if read_address in memory:
                pending = memory[read_address]
            if write:
                memory[address] = data
        else:
            dut.en.value = 1
            dut.we.value = int(write)
            dut.addr.value = address
            dut.wdata.value = data
            if write:
                memory[address] = data
            elif address in memory:
                pending = memory[address]
        await RisingEdge(dut.clk)


async def start_clock(dut):
    import cocotb as _cocotb
    from cocotb.clock import Clock

    _cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start(start_high=False))
    await Timer(1, unit="ns")
