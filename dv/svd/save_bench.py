import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer


class RandomReady:
    """Drives a ready input high in each cycle with the given probability."""

    def __init__(self, dut, rng, rate, ready):
        self.dut = dut
        self.rng = rng
        self.rate = rate
        self.port = getattr(dut, ready)
        self.ready = 0

    def drive(self, cycle):
        self.ready = int(self.rng.random() < self.rate)
        self.port.value = self.ready


async def reset(dut, inputs, check=None):
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    for name in inputs:
        getattr(dut, name).value = 0
    dut.rst_n.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk)
        if check is not None:
            check(dut)
    dut.rst_n.value = 1


async def run(dut, models, until, limit, counts, detail=None):
    # every model drives after the falling edge and samples 1 ns later, in list order
    for _ in range(limit):
        await FallingEdge(dut.clk)
        for model in models:
            model.drive(counts["cycle"])
        await Timer(1, unit="ns")
        for model in models:
            model.sample(counts["cycle"])
        counts["cycle"] += 1
        if until():
            return
    message = f"cycle watchdog: no end within {limit} cycles"
    if detail is not None:
        message += f", {detail(dut)}"
    raise AssertionError(message)


def random_header(rng, ctx, frames):
    # the header fields of a save image, solver state included
    return dict(context=ctx, ensemble=rng.getrandbits(32), frames=frames, sweeps=rng.randrange(1, 31),
                trace=rng.getrandbits(32), skip_level=rng.getrandbits(32), stop_level=rng.getrandbits(32),
                steps=rng.getrandbits(32), skips=rng.getrandbits(32), equal=rng.getrandbits(32))
