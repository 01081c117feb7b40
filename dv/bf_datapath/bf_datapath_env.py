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

from ysr_model import acq  # noqa: E402

LANES = 128
RF_READ_LATENCY = 2
LATENCY = 18

TAG_FIELDS = [("ctx", 3), ("angle", 4), ("slot", 2), ("first_angle", 1), ("last_angle", 1),
              ("first_pixel", 1), ("last_pixel", 1), ("broken", 1), ("idle", 1), ("pixel", 15)]
CTL_FIELDS = [("valid", 1), ("sample", 9), ("frac", 4), ("phase", 10), ("weight", 16)]
CTL_BITS = sum(width for _, width in CTL_FIELDS)


def pack_fields(fields, values):
    word = 0
    for name, width in fields:
        word = (word << width) | (int(values.get(name, 0)) & ((1 << width) - 1))
    return word


def unpack_fields(fields, word):
    values = {}
    for name, width in reversed(fields):
        values[name] = word & ((1 << width) - 1)
        word >>= width
    return values


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def pack_lanes(words, width):
    packed = 0
    for lane in reversed(range(len(words))):
        packed = (packed << width) | int(words[lane])
    return packed


def pack_iq(samples):
    samples = np.asarray(samples, dtype=np.int64)
    words = (samples[:, 0] & 0xFFFF) | ((samples[:, 1] & 0xFFFF) << 16)
    return pack_lanes(words, 32)


@dataclass
class PixelCycle(uvm_sequence_item):
    tag_valid: int = 0
    tag: dict = field(default_factory=dict)
    valid: np.ndarray = field(default_factory=lambda: np.zeros(LANES, dtype=np.int64))
    sample: np.ndarray = field(default_factory=lambda: np.zeros(LANES, dtype=np.int64))
    frac: np.ndarray = field(default_factory=lambda: np.zeros(LANES, dtype=np.int64))
    phase: np.ndarray = field(default_factory=lambda: np.zeros(LANES, dtype=np.int64))
    weight: np.ndarray = field(default_factory=lambda: np.zeros(LANES, dtype=np.int64))
    even: np.ndarray = field(default_factory=lambda: np.zeros((LANES, 2), dtype=np.int64))
    odd: np.ndarray = field(default_factory=lambda: np.zeros((LANES, 2), dtype=np.int64))
    cycle: int = -1

    def __post_init__(self):
        uvm_sequence_item.__init__(self, "pixel_cycle")

    def ctl_word(self):
        words = [pack_fields(CTL_FIELDS, dict(valid=self.valid[lane], sample=self.sample[lane],
                                              frac=self.frac[lane], phase=self.phase[lane],
                                              weight=self.weight[lane])) for lane in range(LANES)]
        return pack_lanes(words, CTL_BITS)


def expected_sum(item):
    # independent evaluation of the lane formulas, tables taken from the model
    if not item.tag_valid or item.tag.get("idle", 0):
        return 0, 0
    odd_sample = (item.sample & 1).astype(bool)
    near = np.where(odd_sample[:, None], item.odd, item.even)
    far = np.where(odd_sample[:, None], item.even, item.odd)
    frac = item.frac[:, None]
    interp = near * (16 - frac) + far * frac
    vi, vq = interp[:, 0], interp[:, 1]
    wc = (item.weight * acq.COS[item.phase]) >> 16
    ws = (item.weight * acq.SIN[item.phase]) >> 16
    re = (vi * wc - vq * ws) >> 15
    im = (vi * ws + vq * wc) >> 15
    valid = item.valid.astype(bool)
    return int(np.where(valid, re, 0).sum()), int(np.where(valid, im, 0).sum())


class CycleCounter:
    def __init__(self, clk):
        self.clk = clk
        self.count = 0
        cocotb.start_soon(self.run())

    async def run(self):
        while True:
            await RisingEdge(self.clk)
            self.count += 1


class ListSequence(uvm_sequence):
    def __init__(self, name, items):
        super().__init__(name)
        self.items = items

    async def body(self):
        for item in self.items:
            await self.start_item(item)
            await self.finish_item(item)


class Driver(uvm_driver):
    def build_phase(self):
        self.dut = ConfigDB().get(self, "", "DUT")
        self.counter = ConfigDB().get(self, "", "COUNTER")
        self.sent = []
        self.pending_rf = []

    def drive_idle(self):
        self.dut.tag_valid.value = 0
        self.dut.tag.value = 0
        self.dut.lane_ctl.value = 0

    def drive_rf(self):
        due = [item for item in self.pending_rf if self.counter.count - item.cycle == RF_READ_LATENCY]
        if due:
            self.dut.rd_even.value = pack_iq(due[0].even)
            self.dut.rd_odd.value = pack_iq(due[0].odd)
        self.pending_rf = [item for item in self.pending_rf
                           if self.counter.count - item.cycle < RF_READ_LATENCY]

    async def run_phase(self):
        self.drive_idle()
        while True:
            item = await self.seq_item_port.get_next_item()
            await RisingEdge(self.dut.clk)
            item.cycle = self.counter.count
            self.dut.tag_valid.value = item.tag_valid
            self.dut.tag.value = pack_fields(TAG_FIELDS, item.tag)
            self.dut.lane_ctl.value = item.ctl_word()
            self.pending_rf.append(item)
            self.drive_rf()
            self.sent.append(item)
            self.seq_item_port.item_done()

    async def flush(self, cycles):
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
            self.drive_idle()
            self.drive_rf()


class Monitor(uvm_component):
    def build_phase(self):
        self.dut = ConfigDB().get(self, "", "DUT")
        self.counter = ConfigDB().get(self, "", "COUNTER")
        self.ap = uvm_analysis_port("ap", self)

    async def run_phase(self):
        while True:
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            if int(self.dut.rst_n.value) and int(self.dut.out_valid.value):
                tag = unpack_fields(TAG_FIELDS, int(self.dut.out_tag.value))
                word = int(self.dut.out_sum.value)
                self.ap.write((self.counter.count, tag, signed(word, 28), signed(word >> 28, 28)))


class Scoreboard(uvm_subscriber):
    def build_phase(self):
        self.outputs = []

    def write(self, transaction):
        self.outputs.append(transaction)

    def check(self, sent):
        expected = [item for item in sent if item.tag_valid]
        assert len(self.outputs) == len(expected), f"{len(self.outputs)} outputs for {len(expected)} tags"
        for item, (cycle, tag, out_i, out_q) in zip(expected, self.outputs):
            assert cycle - item.cycle == LATENCY, f"latency {cycle - item.cycle}"
            want_tag = {name: int(item.tag.get(name, 0)) for name, _ in TAG_FIELDS}
            assert tag == want_tag, f"tag {tag} != {want_tag}"
            want_i, want_q = expected_sum(item)
            assert (out_i, out_q) == (want_i, want_q), \
                f"pixel {want_tag['pixel']} cycle {item.cycle}: got {(out_i, out_q)} want {(want_i, want_q)}"
        return len(expected)


class DatapathEnv(uvm_env):
    def build_phase(self):
        self.sequencer = uvm_sequencer("sequencer", self)
        self.driver = Driver("driver", self)
        self.monitor = Monitor("monitor", self)
        self.scoreboard = Scoreboard("scoreboard", self)

    def connect_phase(self):
        self.driver.seq_item_port.connect(self.sequencer.seq_item_export)
        self.monitor.ap.connect(self.scoreboard.analysis_export)


async def start_clock_and_reset(dut):
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start(start_high=False))
    dut.rst_n.value = 0
    dut.tag_valid.value = 0
    dut.tag.value = 0
    dut.lane_ctl.value = 0
    dut.rd_even.value = 0
    dut.rd_odd.value = 0
    await ClockCycles(dut.clk, 3)
    dut.rst_n.value = 1
