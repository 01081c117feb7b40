import cocotb
import numpy as np
import pyuvm
from cocotb.triggers import RisingEdge
from pyuvm import ConfigDB, uvm_test

from compound_env import (HOLD_LAG, CompoundEnv, Firing, Group, ListSequence, Sink, Upstream,
                          check_frames, drive_shifts, random_group, start_clock_and_reset)
from cycle_watchdog import WatchedTest

DRAIN_CYCLES = 600


class CompoundTest(WatchedTest, uvm_test):
    seed = 3
    ready_rate = 1.0
    hold_lag = HOLD_LAG

    def build_phase(self):
        self.dut = cocotb.top
        self.rng = np.random.default_rng(self.seed)
        self.upstream = Upstream(self.dut, self.hold_lag)
        ConfigDB().set(None, "*", "DUT", self.dut)
        ConfigDB().set(None, "*", "UPSTREAM", self.upstream)
        self.env = CompoundEnv("env", self)
        self.shifts = [(int(self.rng.integers(0, 8)), int(self.rng.integers(0, 16))) for _ in range(8)]

    def groups(self):
        raise NotImplementedError

    async def run_phase(self):
        self.raise_objection()
        drive_shifts(self.dut, self.shifts)
        await start_clock_and_reset(self.dut)
        self.sink = Sink(self.dut, self.rng, self.ready_rate)
        await self.play(self.groups())
        self.drop_objection()

    async def play(self, groups):
        await ListSequence("groups", groups).start(self.env.sequencer)
        await self.env.driver.idle(DRAIN_CYCLES)
        checked = check_frames(self.env.driver.sent, self.env.beats.frames, self.env.releases.releases,
                               self.shifts)
        assert self.env.beats.current == [], "frame without a last beat"
        self.extra_check(checked)

    def extra_check(self, checked):
        assert checked > 0


@pyuvm.test()
class OneAngleGroups(CompoundTest):
    """one-angle groups are first and last angle at once, grids padded to 64 pixels"""

    expected_cycles = 1_290

    def groups(self):
        return [random_group(self.rng, ctx=ctx, pixels=pixels, angles=1)
                for ctx, pixels in [(0, 64), (1, 72), (2, 136), (3, 200), (4, 64), (5, 88)]]


@pyuvm.test()
class ThreeAngleGroups(CompoundTest):
    """three angles, random even gaps, random contexts and shifts"""

    expected_cycles = 2_230

    def groups(self):
        return [random_group(self.rng, ctx=int(self.rng.integers(8)), pixels=int(self.rng.choice([64, 80, 128])),
                             angles=3) for _ in range(5)]


@pyuvm.test()
class Saturation(CompoundTest):
    """sums saturate at 24 bits, outputs at 16 bits, every shift extreme"""

    expected_cycles = 2_240

    def build_phase(self):
        super().build_phase()
        self.shifts = [(0, 0), (7, 15), (0, 15), (7, 0), (1, 3), (3, 8), (0, 1), (2, 0)]

    def groups(self):
        groups = []
        for ctx in range(8):
            group = random_group(self.rng, ctx=ctx, pixels=64, angles=3, amplitude=1 << 27)
            group.firings[0].trees[:8] = (1 << 27) - 1
            group.firings[1].trees[:8] = (1 << 27) - 1
            group.firings[0].trees[8:16] = -(1 << 27)
            group.firings[1].trees[8:16] = -(1 << 27)
            group.firings[2].trees[16:24] = 1 << 23
            groups.append(group)
        return groups

    def extra_check(self, checked):
        assert checked == 8
        words = [data for frame in self.env.beats.frames for _, data, _, _ in frame[:1]]
        halves = [(word >> (16 * k)) & 0xFFFF for word in words for k in range(32)]
        assert 0x7FFF in halves and 0x8000 in halves, "no output saturated"


@pyuvm.test()
class AlternateBuffers(CompoundTest):
    """groups back to back in alternate buffers, a large grid between small ones"""

    expected_cycles = 4_260

    def groups(self):
        groups = []
        for pixels in [512, 64, 64, 512, 72, 64]:
            group = random_group(self.rng, ctx=int(self.rng.integers(8)), pixels=pixels,
                                 angles=int(self.rng.choice([1, 2, 3])), gap_choices=(0,))
            groups.append(group)
        return groups

    def extra_check(self, checked):
        assert checked == 6
        starts = self.env.driver.starts
        assert all(later - earlier in (64, 72, 512) for earlier, later in zip(starts, starts[1:])
                   if later - earlier < 600), "groups were not issued back to back"


@pyuvm.test()
class BrokenGroups(CompoundTest):
    """a missing firing drops the frame and returns the ring frame, later groups are intact"""

    expected_cycles = 1_530

    def groups(self):
        groups = []
        for broken_angle in [1, 2, 0, None]:
            group = random_group(self.rng, ctx=int(self.rng.integers(8)), pixels=64, angles=3)
            if broken_angle is not None:
                group.firings[broken_angle] = Firing()
            groups.append(group)
        empty = Group(ctx=6, pixels=64, firings=[Firing()], gaps=[0])
        groups += [empty, random_group(self.rng, ctx=5, pixels=96, angles=2)]
        everything_lost = Group(ctx=2, pixels=64, firings=[Firing(), Firing(), Firing()], gaps=[0, 0, 0])
        groups += [everything_lost, random_group(self.rng, ctx=1, pixels=64, angles=1)]
        return groups

    def extra_check(self, checked):
        assert checked == 3
        assert len(self.env.releases.releases) == 5


@pyuvm.test()
class PhasePerGroup(CompoundTest):
    """each group keeps its own cycle phase, also one that opens on an empty firing"""

    expected_cycles = 1_530

    def groups(self):
        groups = []
        for parity, empty_first in [(0, False), (1, True), (0, True), (1, False), (0, False)]:
            group = random_group(self.rng, ctx=int(self.rng.integers(8)), pixels=64, angles=3)
            group.parity = parity
            if empty_first:
                group.firings[0] = Firing()
            groups.append(group)
        return groups

    def extra_check(self, checked):
        assert checked == 3
        assert len(self.env.releases.releases) == 2


@pyuvm.test()
class OddGapRespected(CompoundTest):
    """a firing asked for two cycles after the previous one ends waits for the next even cycle"""

    expected_cycles = 1_450

    def groups(self):
        groups = []
        for _ in range(4):
            group = random_group(self.rng, ctx=int(self.rng.integers(8)), pixels=64, angles=3, gap_choices=(1,))
            groups.append(group)
        return groups

    def extra_check(self, checked):
        assert checked == 4
        starts = self.env.driver.starts
        assert all((later - earlier) % 2 == 0 for earlier, later in zip(starts, starts[1:]))
        assert any(later - earlier == 66 for earlier, later in zip(starts, starts[1:]))


@pyuvm.test()
class Backpressure(CompoundTest):
    """slow frame sink, pixel hold stops the source, nothing lost"""

    expected_cycles = 14_900
    ready_rate = 0.02

    def groups(self):
        return [random_group(self.rng, ctx=int(self.rng.integers(8)), pixels=int(self.rng.choice([72, 88, 136])),
                             angles=1, gap_choices=(0,)) for _ in range(12)]

    async def play(self, groups):
        held = []
        fill = []

        async def watch():
            while True:
                await RisingEdge(self.dut.clk)
                held.append(int(self.dut.pixel_hold.value))
                fill.append(int(self.dut.u_pack.fifo_count.value))

        cocotb.start_soon(watch())
        await ListSequence("groups", groups).start(self.env.sequencer)
        await self.env.driver.idle(12000)
        checked = check_frames(self.env.driver.sent, self.env.beats.frames, self.env.releases.releases,
                               self.shifts)
        assert checked == 12
        assert sum(held) > 100, "pixel hold never engaged"
        self.logger.info("output fifo peaked at %d entries", max(fill))
        assert max(fill) > 64 - 8, "the spare entries were never used"


@pyuvm.test()
class StalledSink(CompoundTest):
    """the sink takes nothing for a long time, the fifo fills to the hold limit and no beat is lost"""

    expected_cycles = 5_160
    ready_rate = 0.0

    def groups(self):
        return [random_group(self.rng, ctx=int(self.rng.integers(8)), pixels=int(self.rng.choice([72, 136, 200])),
                             angles=1, gap_choices=(0,)) for _ in range(16)]

    async def play(self, groups):
        fill = []

        async def watch():
            while True:
                await RisingEdge(self.dut.clk)
                fill.append(int(self.dut.u_pack.fifo_count.value))
                if len(fill) == 3000:
                    self.sink.rate = 1.0

        cocotb.start_soon(watch())
        await ListSequence("groups", groups).start(self.env.sequencer)
        await self.env.driver.idle(DRAIN_CYCLES)
        assert check_frames(self.env.driver.sent, self.env.beats.frames, self.env.releases.releases,
                            self.shifts) == 16
        self.logger.info("output fifo peaked at %d entries", max(fill[:3000]))
        assert max(fill[:3000]) > 64 - 8


@pyuvm.test()
class ResetMidGroup(CompoundTest):
    """reset inside a group, then a pixel in the first cycle after reset"""

    expected_cycles = 960

    async def run_phase(self):
        self.raise_objection()
        drive_shifts(self.dut, self.shifts)
        await start_clock_and_reset(self.dut)
        Sink(self.dut, self.rng, 1.0)
        driver = self.env.driver
        aborted = random_group(self.rng, ctx=3, pixels=128, angles=3)
        await driver.drive_group(aborted, limit=128 + 40)
        driver.dut.rst_n.value = 0
        await driver.cycle()
        await driver.cycle()
        assert int(self.dut.frame_valid.value) == 0 and int(self.dut.ring_release_valid.value) == 0
        self.env.beats.frames.clear()
        self.env.beats.current.clear()
        self.env.releases.releases.clear()
        # reset ends in the cycle that carries the first pixel, so the first active edge takes it
        driver.release_reset = True
        driver.upstream.history = [0] * len(driver.upstream.history)
        group = random_group(self.rng, ctx=4, pixels=64, angles=2, gap_choices=(0,))
        group.parity = (self.upstream.cycle + 1) % 2
        first_cycle = self.upstream.cycle + 1
        await driver.drive_group(group)
        assert driver.starts[-2] == first_cycle, "first pixel did not follow reset at once"
        await driver.idle(DRAIN_CYCLES)
        check_frames([group], self.env.beats.frames, self.env.releases.releases, self.shifts)
        self.drop_objection()
