import cocotb
import numpy as np
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge
from pyuvm import ConfigDB, uvm_test

from bf_datapath_env import (LANES, LATENCY, CycleCounter, DatapathEnv, ListSequence, PixelCycle, acq,
                             start_clock_and_reset)
from cycle_watchdog import WatchedTest


def random_tag(rng, pixel, idle=False):
    return dict(ctx=rng.integers(8), angle=rng.integers(16), slot=rng.integers(3),
                first_angle=rng.integers(2), last_angle=rng.integers(2), first_pixel=int(pixel == 0),
                last_pixel=0, broken=int(idle and rng.integers(2)), idle=int(idle), pixel=pixel)


def random_cycle(rng, pixel, valid_rate=0.9, amplitude=32768, idle=False):
    item = PixelCycle(tag_valid=1, tag=random_tag(rng, pixel, idle))
    item.valid = (rng.random(LANES) < valid_rate).astype(np.int64)
    item.sample = rng.integers(0, 384, LANES)
    item.frac = rng.integers(0, 16, LANES)
    item.phase = rng.integers(0, 1024, LANES)
    item.weight = rng.integers(0, 65536, LANES)
    item.even = rng.integers(-amplitude, amplitude, (LANES, 2))
    item.odd = rng.integers(-amplitude, amplitude, (LANES, 2))
    return item


class DatapathTest(WatchedTest, uvm_test):
    seed = 1

    def build_phase(self):
        self.dut = cocotb.top
        self.counter = CycleCounter(self.dut.clk)
        ConfigDB().set(None, "*", "DUT", self.dut)
        ConfigDB().set(None, "*", "COUNTER", self.counter)
        self.env = DatapathEnv("env", self)
        self.rng = np.random.default_rng(self.seed)

    def items(self):
        raise NotImplementedError

    def extra_check(self, sent):
        pass

    async def run_phase(self):
        self.raise_objection()
        await start_clock_and_reset(self.dut)
        await self.play(self.items())
        self.drop_objection()

    async def play(self, items):
        await ListSequence("stimulus", items).start(self.env.sequencer)
        await self.env.driver.flush(LATENCY + 4)
        checked = self.env.scoreboard.check(self.env.driver.sent)
        assert checked > 0
        self.extra_check(self.env.driver.sent)


@pyuvm.test()
class RandomLanes(DatapathTest):
    """random controls and samples on all lanes, occasional gaps and idle tags"""

    expected_cycles = 450

    def items(self):
        items = []
        for pixel in range(400):
            if self.rng.random() < 0.05:
                items.append(PixelCycle())
            items.append(random_cycle(self.rng, pixel, idle=self.rng.random() < 0.05))
        return items


@pyuvm.test()
class Extremes(DatapathTest):
    """full-scale samples, weight 65535, every phase and every fraction"""

    expected_cycles = 70

    def items(self):
        items = []
        phases = np.arange(1024)
        full_scale = [(32767, 32767), (-32768, -32768), (32767, -32768), (-32768, 32767)]
        for pixel in range(8):
            item = PixelCycle(tag_valid=1, tag=dict(pixel=pixel, first_pixel=int(pixel == 0)))
            item.valid[:] = 1
            item.weight[:] = 65535
            item.phase = phases[pixel * LANES:(pixel + 1) * LANES].copy()
            item.frac = np.arange(LANES) % 16
            item.sample = np.arange(LANES) % 384
            for lane in range(LANES):
                item.even[lane] = full_scale[lane % 4]
                item.odd[lane] = full_scale[(lane // 4 + pixel) % 4]
            items.append(item)
        for phase in (0, 128, 256, 384, 512, 640, 768, 896):
            for sample_value in (-32768, 32767):
                for frac in (0, 15):
                    item = PixelCycle(tag_valid=1, tag=dict(pixel=len(items)))
                    item.valid[:] = 1
                    item.weight[:] = 65535
                    item.phase[:] = phase
                    item.frac[:] = frac
                    item.sample = np.arange(LANES) % 2
                    item.even[:] = sample_value
                    item.odd[:] = sample_value
                    items.append(item)
        return items

    def extra_check(self, sent):
        outputs = self.env.scoreboard.outputs
        peak = max(max(abs(out_i), abs(out_q)) for _, _, out_i, out_q in outputs)
        assert peak >= (1 << 26), f"extreme case peaked at {peak} only"


@pyuvm.test()
class InvalidLanes(DatapathTest):
    """lanes marked invalid add nothing whatever their samples and weight"""

    expected_cycles = 150

    def items(self):
        items = []
        for pixel in range(120):
            item = random_cycle(self.rng, pixel, valid_rate=[0.0, 0.1, 0.5][pixel % 3])
            items.append(item)
        return items

    def extra_check(self, sent):
        outputs = self.env.scoreboard.outputs
        empty = [out for item, out in zip([s for s in sent if s.tag_valid], outputs) if not item.valid.any()]
        assert empty and all(out[2] == 0 and out[3] == 0 for out in empty)


@pyuvm.test()
class BackToBackFirings(DatapathTest):
    """firings without bubbles, empty-token idle tags between them, tags pass unchanged"""

    expected_cycles = 140

    def items(self):
        items = []
        for firing in range(6):
            pixels = int(self.rng.choice([8, 16, 24]))
            ctx = int(self.rng.integers(8))
            for pixel in range(pixels):
                item = random_cycle(self.rng, pixel)
                item.tag.update(ctx=ctx, angle=firing, first_pixel=int(pixel == 0),
                                last_pixel=int(pixel == pixels - 1), first_angle=int(firing == 0),
                                last_angle=int(firing == 5))
                items.append(item)
            if firing % 2:
                idle = random_cycle(self.rng, 0, idle=True)
                idle.tag.update(ctx=ctx, broken=1)
                items.append(idle)
        return items

    def extra_check(self, sent):
        outputs = self.env.scoreboard.outputs
        cycles = [cycle for cycle, _, _, _ in outputs]
        assert cycles == list(range(cycles[0], cycles[0] + len(cycles))), "bubble in the output stream"
        idle = [out for out in outputs if out[1]["idle"]]
        assert idle and all(out[2] == 0 and out[3] == 0 for out in idle)


@pyuvm.test()
class ModelFiring(DatapathTest):
    """lane controls and sums from the reference model on a small grid"""

    expected_cycles = 130

    def build_phase(self):
        super().build_phase()
        self.cfg = acq.AcqConfig(channels=32, samples=96, cols=8, rows=12, grid_x0=-40, grid_z0=120,
                                 grid_dx=9, grid_dz=11, elem_x0=-128, elem_pitch=8, fnum=40,
                                 demod_step=2917, angles=[acq.AngleEntry(origin=-300, dcol=37, drow=-5)])
        self.cfg.window = [int(v) for v in np.linspace(65535, 20000, acq.WINDOW_ENTRIES)]
        self.rf = self.rng.integers(-20000, 20000, (LANES, self.cfg.samples, 2))

    def items(self):
        control = acq.lane_controls(self.cfg, self.cfg.angles[0], lanes=LANES)
        assert control["valid"].any() and not control["valid"].all()
        items = []
        for pixel in range(self.cfg.pixels):
            valid = control["valid"][pixel].astype(np.int64)
            sample = np.where(valid == 1, control["sample"][pixel], 0)
            item = PixelCycle(tag_valid=1, tag=dict(pixel=pixel, first_pixel=int(pixel == 0),
                                                    last_pixel=int(pixel == self.cfg.pixels - 1)))
            item.valid = valid
            item.sample = sample
            item.frac = np.where(valid == 1, control["frac"][pixel], 0)
            item.phase = np.where(valid == 1, control["phase"][pixel], 0)
            item.weight = control["weight"][pixel]
            lanes = np.arange(LANES)
            item.even = self.rf[lanes, np.minimum(2 * ((sample + 1) >> 1), self.cfg.samples - 2)]
            item.odd = self.rf[lanes, 2 * (sample >> 1) + 1]
            items.append(item)
        return items

    def extra_check(self, sent):
        tree = acq.beamform_firing(self.rf[:self.cfg.channels], self.cfg, self.cfg.angles[0])
        got = np.array([[out_i, out_q] for _, _, out_i, out_q in self.env.scoreboard.outputs])
        assert np.array_equal(got, tree), "datapath differs from the reference model"
        assert np.abs(tree).max() > 0


@pyuvm.test()
class ResetMidStream(DatapathTest):
    """reset with pixels in flight, then a pixel in the first cycle after reset"""

    expected_cycles = 80

    def items(self):
        return [random_cycle(self.rng, pixel) for pixel in range(40)]

    async def run_phase(self):
        self.raise_objection()
        await start_clock_and_reset(self.dut)
        await ListSequence("before", [random_cycle(self.rng, pixel) for pixel in range(10)]).start(
            self.env.sequencer)
        await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 0
        self.dut.tag_valid.value = 0
        await ClockCycles(self.dut.clk, 2)
        assert int(self.dut.out_valid.value) == 0
        self.env.scoreboard.outputs.clear()
        self.env.driver.sent.clear()
        self.dut.rst_n.value = 1
        await self.play(self.items())
        assert self.env.driver.sent[0].cycle == self.env.scoreboard.outputs[0][0] - LATENCY
        self.drop_objection()
