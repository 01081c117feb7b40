import random

import cocotb
import pyuvm
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge
from pyuvm import uvm_component, uvm_env, uvm_test

from cycle_watchdog import WatchedTest

LATENCY = 17
DEPTH_MIN = 16
DEPTH_MAX = (1 << 17) - 1


def gain(depth, fnum):
    return ((1 << 20) * fnum) // depth


class RecipBench(uvm_component):
    """Feeds depth and f-number pairs and compares every result with integer division."""

    def build_phase(self):
        self.dut = cocotb.top
        self.pipe = [None] * LATENCY
        self.checked = 0
        self.errors = []

    async def cycle(self, depth, fnum, enable=1):
        dut = self.dut
        await FallingEdge(dut.clk)
        expected = self.pipe[-1]
        if expected is not None:
            got = int(dut.gain.value)
            want = gain(*expected)
            self.checked += 1
            if got != want and len(self.errors) < 20:
                self.errors.append(f"depth {expected[0]} fnum {expected[1]}: gain {got}, expected {want}")
        dut.depth.value = depth
        dut.fnum.value = fnum
        dut.enable.value = enable
        if enable:
            self.pipe = [(depth, fnum)] + self.pipe[:-1]

    async def flush(self):
        for _ in range(LATENCY + 1):
            await self.cycle(DEPTH_MIN, 0)


class RecipEnv(uvm_env):
    def build_phase(self):
        self.bench = RecipBench("bench", self)


class RecipTest(WatchedTest, uvm_test):
    def build_phase(self):
        self.env = RecipEnv("env", self)

    async def run_phase(self):
        self.raise_objection()
        bench = self.env.bench
        cocotb.start_soon(Clock(bench.dut.clk, 10, unit="ns").start())
        await self.scenario(bench)
        await bench.flush()
        bench.logger.info(f"{bench.checked} quotients compared")
        assert not bench.errors, f"{len(bench.errors)} mismatches, first: {bench.errors[0]}"
        self.drop_objection()

    async def scenario(self, bench):
        raise NotImplementedError


@pyuvm.test()
class EveryDepth(RecipTest):
    """Every depth from 16 to 2^17-1 at the largest f-number."""

    expected_cycles = 132_000

    async def scenario(self, bench):
        for depth in range(DEPTH_MIN, DEPTH_MAX + 1):
            await bench.cycle(depth, 255)
        assert bench.checked > DEPTH_MAX - DEPTH_MIN - LATENCY


@pyuvm.test()
class RandomPairs(RecipTest):
    """Random depth and f-number pairs, quotients next to a power of two, and enable gaps."""

    expected_cycles = 30_100

    async def scenario(self, bench):
        rng = random.Random(12)
        for _ in range(30000):
            depth = rng.randint(DEPTH_MIN, DEPTH_MAX)
            fnum = rng.randint(0, 255)
            if rng.random() < 0.2:
                fnum = rng.randint(1, 255)
                quotient = rng.randint(1, gain(DEPTH_MIN, fnum))
                depth = max(DEPTH_MIN, min(DEPTH_MAX, ((1 << 20) * fnum) // quotient))
            await bench.cycle(depth, fnum, enable=int(rng.random() < 0.8))
        assert bench.checked > 20000
