import sys
from dataclasses import dataclass, field
from pathlib import Path

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge
from pyuvm import (ConfigDB, uvm_analysis_port, uvm_component, uvm_driver, uvm_env, uvm_sequence,
                   uvm_sequence_item, uvm_sequencer, uvm_subscriber)

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from ysr_model import acq, memory  # noqa: E402

CONTEXTS = 8
TREE_BITS = 28
HOLD_LAG = 48

TAG_FIELDS = [("ctx", 3), ("angle", 4), ("slot", 2), ("first_angle", 1), ("last_angle", 1),
              ("first_pixel", 1), ("last_pixel", 1), ("broken", 1), ("idle", 1), ("pixel", 15)]
ACQ_FIELDS = [("channels", 8), ("samples", 10), ("cols", 9), ("rows", 9), ("angles", 5), ("grid_x0", 16),
              ("grid_z0", 16), ("grid_dx", 5), ("grid_dz", 5), ("elem_x0", 16), ("elem_pitch", 8),
              ("fnum", 8), ("demod_step", 16), ("sum_shift", 3), ("out_shift", 4)]
ACQ_BITS = sum(width for _, width in ACQ_FIELDS)


def pack_fields(fields, values):
    word = 0
    for name, width in fields:
        word = (word << width) | (int(values.get(name, 0)) & ((1 << width) - 1))
    return word


def pack_tree(tree):
    mask = (1 << TREE_BITS) - 1
    return ((int(tree[1]) & mask) << TREE_BITS) | (int(tree[0]) & mask)


@dataclass
class Firing:
    trees: np.ndarray = None
    broken: bool = False

    @property
    def full(self):
        return self.trees is not None


@dataclass
class Group(uvm_sequence_item):
    ctx: int = 0
    pixels: int = 64
    firings: list = field(default_factory=list)
    gaps: list = field(default_factory=list)
    parity: int = 0
    odd_start: int = -1

    def __post_init__(self):
        uvm_sequence_item.__init__(self, "group")

    @property
    def broken(self):
        return any(not firing.full or firing.broken for firing in self.firings)

    def trees(self):
        return [firing.trees for firing in self.firings]


def random_group(rng, ctx, pixels, angles, amplitude=1 << 22, gap_choices=(0, 1, 2, 5)):
    firings = [Firing(trees=rng.integers(-amplitude, amplitude, (pixels, 2))) for _ in range(angles)]
    gaps = [int(rng.choice(gap_choices)) for _ in range(angles)]
    return Group(ctx=ctx, pixels=pixels, firings=firings, gaps=gaps)


def expected_beats(group, shifts):
    cfg = acq.AcqConfig(sum_shift=shifts[group.ctx][0], out_shift=shifts[group.ctx][1])
    frame = acq.compound_group(group.trees(), cfg)
    return memory.frame_beats(frame)


class ListSequence(uvm_sequence):
    def __init__(self, name, items):
        super().__init__(name)
        self.items = items

    async def body(self):
        for item in self.items:
            await self.start_item(item)
            await self.finish_item(item)


class Upstream:
    """cycle counter and pixel hold as the delay generator sees it, some cycles late"""

    def __init__(self, dut, lag):
        self.dut = dut
        self.cycle = 0
        self.history = [1] * (lag + 1)
        cocotb.start_soon(self.run())

    async def run(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle += 1
            self.history = self.history[1:] + [int(self.dut.pixel_hold.value)]

    @property
    def hold(self):
        return self.history[0]


class Driver(uvm_driver):
    def build_phase(self):
        self.dut = ConfigDB().get(self, "", "DUT")
        self.upstream = ConfigDB().get(self, "", "UPSTREAM")
        self.sent = []
        self.starts = []
        self.release_reset = False

    async def cycle(self, valid=0, tag=None, tree=(0, 0)):
        await RisingEdge(self.dut.clk)
        if self.release_reset:
            self.dut.rst_n.value = 1
            self.release_reset = False
        self.dut.in_valid.value = valid
        self.dut.in_tag.value = pack_fields(TAG_FIELDS, tag or {})
        self.dut.in_sum.value = pack_tree(tree)

    async def run_phase(self):
        while True:
            group = await self.seq_item_port.get_next_item()
            await self.drive_group(group)
            self.sent.append(group)
            self.seq_item_port.item_done()

    async def drive_group(self, group, limit=None):
        count = len(group.firings)
        driven = 0
        for angle, firing in enumerate(group.firings):
            base = dict(ctx=group.ctx, angle=angle, first_angle=int(angle == 0),
                        last_angle=int(angle == count - 1), broken=int(firing.broken))
            for _ in range(group.gaps[angle] if angle < len(group.gaps) else 0):
                await self.cycle()
            if not firing.full:
                await self.cycle(1, dict(base, idle=1, broken=1))
                continue
            # the next cycle is upstream.cycle + 1; full firings begin on even cycles
            want_odd = group.parity ^ int(0 <= group.odd_start <= angle)
            while (self.upstream.cycle + 1) % 2 != int(want_odd) or self.upstream.hold:
                await self.cycle()
            start = self.upstream.cycle + 1
            self.starts.append(start)
            for pixel in range(group.pixels):
                if limit is not None and driven == limit:
                    return
                driven += 1
                while (self.upstream.cycle + 1 - start) % 2 != pixel % 2 or self.upstream.hold:
                    await self.cycle()
                tag = dict(base, first_pixel=int(pixel == 0), last_pixel=int(pixel == group.pixels - 1),
                           pixel=pixel)
                await self.cycle(1, tag, firing.trees[pixel])

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.cycle()


class Monitor(uvm_component):
    def build_phase(self):
        self.dut = ConfigDB().get(self, "", "DUT")
        self.beat_port = uvm_analysis_port("beat_port", self)
        self.release_port = uvm_analysis_port("release_port", self)

    async def run_phase(self):
        while True:
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            if not int(self.dut.rst_n.value):
                continue
            if int(self.dut.frame_valid.value) and int(self.dut.frame_ready.value):
                word = int(self.dut.frame.value)
                self.beat_port.write((word >> 514, (word >> 2) & ((1 << 512) - 1), (word >> 1) & 1, word & 1))
            if int(self.dut.ring_release_valid.value):
                word = int(self.dut.ring_release.value)
                self.release_port.write((word >> 10, word & 0x3FF))


class BeatCollector(uvm_subscriber):
    def build_phase(self):
        self.frames = []
        self.current = []

    def write(self, beat):
        self.current.append(beat)
        if beat[2]:
            self.frames.append(self.current)
            self.current = []


class ReleaseCollector(uvm_subscriber):
    def build_phase(self):
        self.releases = []

    def write(self, release):
        self.releases.append(release)


class Sink:
    """frame_ready with a given probability each cycle"""

    def __init__(self, dut, rng, rate=1.0):
        self.dut = dut
        self.rng = rng
        self.rate = rate
        cocotb.start_soon(self.run())

    async def run(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.dut.frame_ready.value = int(self.rng.random() < self.rate)


class CompoundEnv(uvm_env):
    def build_phase(self):
        self.sequencer = uvm_sequencer("sequencer", self)
        self.driver = Driver("driver", self)
        self.monitor = Monitor("monitor", self)
        self.beats = BeatCollector("beats", self)
        self.releases = ReleaseCollector("releases", self)

    def connect_phase(self):
        self.driver.seq_item_port.connect(self.sequencer.seq_item_export)
        self.monitor.beat_port.connect(self.beats.analysis_export)
        self.monitor.release_port.connect(self.releases.analysis_export)


def drive_shifts(dut, shifts):
    word = 0
    for ctx in reversed(range(CONTEXTS)):
        word = (word << ACQ_BITS) | pack_fields(ACQ_FIELDS, dict(sum_shift=shifts[ctx][0],
                                                                 out_shift=shifts[ctx][1], angles=3))
    dut.acq_cfg.value = word


async def start_clock_and_reset(dut):
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start(start_high=False))
    dut.rst_n.value = 0
    dut.in_valid.value = 0
    dut.in_tag.value = 0
    dut.in_sum.value = 0
    dut.frame_ready.value = 0
    await ClockCycles(dut.clk, 3)
    dut.rst_n.value = 1


def check_frames(sent, frames, releases, shifts):
    expected = [group for group in sent if not group.broken]
    assert len(frames) == len(expected), f"{len(frames)} frames for {len(expected)} whole groups"
    for number, (group, beats) in enumerate(zip(expected, frames)):
        want = expected_beats(group, shifts)
        assert len(beats) == len(want), f"frame {number}: {len(beats)} beats, want {len(want)}"
        for index, ((ctx, data, last, drop), word) in enumerate(zip(beats, want)):
            assert ctx == group.ctx and drop == 0, f"frame {number} beat {index}: ctx {ctx} drop {drop}"
            assert last == int(index == len(want) - 1), f"frame {number} beat {index}: last {last}"
            assert data == word, f"frame {number} beat {index} differs"
    want_releases = [(group.ctx, 1) for group in sent if group.broken]
    assert releases == want_releases, f"ring releases {releases}, want {want_releases}"
    return len(expected)
