import math
import random
import sys
from dataclasses import dataclass
from pathlib import Path

import cocotb
import numpy as np
import pyuvm
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge
from pyuvm import uvm_component, uvm_env, uvm_test

from cycle_watchdog import WatchedTest

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))
from ysr_model import acq  # noqa: E402

LANES = 128
CONTEXTS = 8
OUTPUT_LATENCY = 21
LANE_BITS = 40
ADDR_BITS = 8

ACQ_FIELDS = [("channels", 8), ("samples", 10), ("cols", 9), ("rows", 9), ("angles", 5),
              ("grid_x0", 16), ("grid_z0", 16), ("grid_dx", 5), ("grid_dz", 5), ("elem_x0", 16),
              ("elem_pitch", 8), ("fnum", 8), ("demod_step", 16), ("sum_shift", 3), ("out_shift", 4)]
TOKEN_FIELDS = [("ctx", 3), ("angle", 4), ("first", 1), ("last", 1), ("full", 1), ("broken", 1),
                ("slot", 2)]
TAG_FIELDS = [("ctx", 3), ("angle", 4), ("slot", 2), ("first_angle", 1), ("last_angle", 1),
              ("first_pixel", 1), ("last_pixel", 1), ("broken", 1), ("idle", 1), ("pixel", 15)]


def pack(fields, values):
    word = 0
    for name, width in fields:
        word = (word << width) | (int(values[name]) & ((1 << width) - 1))
    return word


def unpack(fields, word):
    values = {}
    for name, width in reversed(fields):
        values[name] = word & ((1 << width) - 1)
        word >>= width
    return values


def acq_word(cfg):
    values = {name: getattr(cfg, name) for name, _ in ACQ_FIELDS if name != "angles"}
    values["angles"] = cfg.angle_count
    return pack(ACQ_FIELDS, values)


def angle_word(entry):
    mask = (1 << 24) - 1
    return ((entry.origin & mask) << 48) | ((entry.dcol & mask) << 24) | (entry.drow & mask)


@dataclass
class Token:
    ctx: int
    angle: int
    first: int
    last: int
    full: int
    broken: int
    slot: int

    def word(self):
        return pack(TOKEN_FIELDS, self.__dict__)


def group_tokens(ctx, cfg, slots, empty=()):
    count = cfg.angle_count
    tokens = []
    for angle in range(count):
        full = angle not in empty
        tokens.append(Token(ctx, angle, int(angle == 0), int(angle == count - 1), int(full),
                            int(not full), next(slots)))
    return tokens


def slot_cycle():
    slot = 0
    while True:
        yield slot
        slot = (slot + 1) % 3


def random_config(rng, channels=None, grid=None, angles=None):
    cols, rows = grid if grid else rng.choice([(8, 8), (16, 8), (8, 16), (16, 16), (64, 1), (24, 4)])
    cfg = acq.AcqConfig(
        channels=channels if channels else rng.choice([16, 32]),
        samples=rng.randint(2, 384),
        cols=cols,
        rows=rows,
        grid_x0=rng.randint(-32768, 32767),
        grid_z0=rng.randint(16, 65535),
        grid_dx=rng.randint(1, 31),
        grid_dz=rng.randint(1, 31),
        elem_x0=rng.randint(-32768, 32767),
        elem_pitch=rng.randint(0, 255),
        fnum=rng.randint(0, 255),
        demod_step=rng.randint(0, 65535),
    )
    count = angles if angles else rng.randint(1, 3)
    cfg.angles = [acq.AngleEntry(rng.randint(-(1 << 23), (1 << 23) - 1),
                                 rng.randint(-(1 << 23), (1 << 23) - 1),
                                 rng.randint(-(1 << 23), (1 << 23) - 1)) for _ in range(count)]
    cfg.window = [rng.randint(0, 65535) for _ in range(acq.WINDOW_ENTRIES)]
    return cfg


def imaging_config(rng, channels=32, cols=16, rows=16, angles=3):
    # a probe-like geometry whose delays mostly fall inside the record
    samples = rng.randint(200, 384)
    cfg = acq.AcqConfig(channels=channels, samples=samples, cols=cols, rows=rows,
                        grid_x0=rng.randint(-300, 0), grid_z0=rng.randint(16, 600),
                        grid_dx=rng.randint(4, 31), grid_dz=rng.randint(4, 31),
                        elem_x0=rng.randint(-300, 0), elem_pitch=rng.randint(8, 24),
                        fnum=rng.randint(16, 80), demod_step=rng.randint(0, 65535))
    cfg.angles = [acq.AngleEntry(rng.randint(-4000, 4000), rng.randint(-300, 300),
                                 rng.randint(200, 300)) for _ in range(angles)]
    cfg.window = [rng.randint(0, 65535) for _ in range(acq.WINDOW_ENTRIES)]
    return cfg


class Expectation:
    """Expected output stream, built from accepted tokens and the reference model."""

    def __init__(self, configs):
        self.configs = configs
        self.cache = {}
        self.items = []
        self.position = 0

    def controls(self, ctx, angle):
        key = (ctx, angle)
        if key not in self.cache:
            cfg = self.configs[ctx]
            control = acq.lane_controls(cfg, cfg.angles[angle], LANES)
            self.cache[key] = control
        return self.cache[key]

    def push(self, token):
        self.items.append(token)

    def clear(self):
        self.items = []
        self.position = 0


class Bench(uvm_component):
    """Drives tokens, answers table reads, toggles pixel_hold and checks every output cycle."""

    def build_phase(self):
        self.dut = cocotb.top
        self.rng = random.Random(1)
        self.configs = [acq.AcqConfig() for _ in range(CONTEXTS)]
        self.expect = Expectation(self.configs)
        self.queue = []
        self.errors = []
        self.cycle = 0
        self.hold_rate = 0.0
        self.hold_burst = 1
        self.hold_left = 0
        self.valid_rate = 1.0
        self.presented = None
        self.table_request = None
        self.hold_history = {}
        self.valid_history = {}
        self.firing_starts = []
        self.firing_ends = []
        self.group_gaps = []
        self.pixels_seen = 0
        self.lanes_checked = 0
        self.weights_checked = 0
        self.tags_seen = 0
        self.releases = []
        self.pending_release = None
        self.current = None
        self.pixel_index = 0
        self.in_reset = True

    def error(self, text):
        if len(self.errors) < 30:
            self.logger.error(text)
        self.errors.append(text)

    def apply_configs(self):
        for ctx, cfg in enumerate(self.configs):
            self.dut.acq_cfg[ctx].value = acq_word(cfg)

    async def reset(self, cycles=5, from_start=False):
        dut = self.dut
        self.in_reset = True
        dut.rst_n.value = 0
        dut.token_valid.value = 0
        dut.token.value = 0
        dut.pixel_hold.value = 0
        dut.tbl_rd_angle.value = 0
        dut.tbl_rd_window.value = 0
        self.apply_configs()
        # a reset held low from time zero has no falling edge, so the flops take it at the first clock edge
        if from_start:
            await RisingEdge(dut.clk)
        for _ in range(cycles):
            await FallingEdge(dut.clk)
            self.check_quiet()
        self.presented = None
        self.table_request = None
        self.expect.clear()
        self.current = None
        self.pixel_index = 0
        self.pending_release = None
        self.hold_history = {}
        self.valid_history = {}
        self.hold_left = 0
        self.cycle = 0
        dut.rst_n.value = 1
        self.in_reset = False

    def check_quiet(self):
        dut = self.dut
        for name in ["token_ready", "tag_valid", "rd_valid", "tbl_rd_valid", "slot_release_valid"]:
            if int(getattr(dut, name).value) != 0:
                self.error(f"{name} high during reset")

    # inputs for the coming clock edge
    def drive(self):
        dut = self.dut
        if self.table_request is not None:
            ctx, is_window, index = self.table_request
            cfg = self.configs[ctx]
            if is_window:
                dut.tbl_rd_window.value = cfg.window[index]
            else:
                entry = cfg.angles[index] if index < cfg.angle_count else acq.AngleEntry(
                    0x123456 - (1 << 24), 7, -9)
                dut.tbl_rd_angle.value = angle_word(entry)
            self.table_request = None
        else:
            dut.tbl_rd_angle.value = self.rng.getrandbits(72)
            dut.tbl_rd_window.value = self.rng.getrandbits(16)

        if self.hold_left > 0:
            self.hold_left -= 1
            hold = 1
        elif self.rng.random() < self.hold_rate:
            self.hold_left = self.rng.randint(1, self.hold_burst) - 1
            hold = 1
        else:
            hold = 0
        dut.pixel_hold.value = hold
        self.hold_history[self.cycle] = hold

        if self.presented is None and self.queue and self.rng.random() < self.valid_rate:
            self.presented = self.queue.pop(0)
        if self.presented is not None:
            dut.token_valid.value = 1
            dut.token.value = self.presented.word()
        else:
            dut.token_valid.value = 0
            dut.token.value = self.rng.getrandbits(13)

    def handshake(self):
        dut = self.dut
        if self.presented is not None and int(dut.token_ready.value):
            self.expect.push(self.presented)
            self.presented = None
        if int(dut.tbl_rd_valid.value):
            self.table_request = (int(dut.tbl_rd_ctx.value), int(dut.tbl_rd_is_window.value),
                                  int(dut.tbl_rd_index.value))

    # outputs of this cycle
    def monitor(self):
        dut = self.dut
        cycle = self.cycle
        rd_valid = int(dut.rd_valid.value)
        tag_valid = int(dut.tag_valid.value)
        self.valid_history[cycle] = rd_valid
        if rd_valid and self.hold_history.get(cycle - 2, 0):
            self.error(f"cycle {cycle}: pixel issued two cycles after pixel_hold")
        if rd_valid and not tag_valid:
            self.error(f"cycle {cycle}: rd_valid without tag_valid")

        release = int(dut.slot_release_valid.value)
        if self.pending_release is not None:
            slot, due = self.pending_release
            if cycle == due:
                if not release or int(dut.slot_release_slot.value) != slot:
                    self.error(f"cycle {cycle}: slot {slot} not released after the last pixel")
                self.pending_release = None
                release = 0
        if release:
            self.error(f"cycle {cycle}: unexpected slot release")

        if not tag_valid:
            return
        tag = unpack(TAG_FIELDS, int(dut.tag.value))
        if self.current is None:
            if self.expect.position >= len(self.expect.items):
                self.error(f"cycle {cycle}: output with no accepted token")
                return
            self.current = self.expect.items[self.expect.position]
            self.expect.position += 1
            self.pixel_index = 0
        token = self.current
        base = dict(ctx=token.ctx, angle=token.angle, slot=token.slot, first_angle=token.first,
                    last_angle=token.last, broken=token.broken)
        for name, value in base.items():
            if tag[name] != value:
                self.error(f"cycle {cycle}: tag {name} {tag[name]} expected {value}")
        if not token.full:
            self.tags_seen += 1
            if not tag["idle"] or rd_valid or tag["pixel"] != 0:
                self.error(f"cycle {cycle}: empty token did not give one idle tag")
            self.current = None
            return

        cfg = self.configs[token.ctx]
        pixels = cfg.pixels
        p = self.pixel_index
        if tag["idle"] or not rd_valid:
            self.error(f"cycle {cycle}: full token gave an idle tag")
        if tag["pixel"] != p or tag["first_pixel"] != int(p == 0) or tag["last_pixel"] != int(
                p == pixels - 1):
            self.error(f"cycle {cycle}: pixel {tag['pixel']} first {tag['first_pixel']} last "
                       f"{tag['last_pixel']} expected pixel {p} of {pixels}")
        if int(dut.rd_slot.value) != token.slot:
            self.error(f"cycle {cycle}: rd_slot {int(dut.rd_slot.value)} expected {token.slot}")
        self.check_lanes(cycle, token, p)
        self.pixels_seen += 1
        if p == 0:
            self.firing_starts.append((cycle, token))
        if p == pixels - 1:
            self.firing_ends.append((cycle, token))
            self.pending_release = (token.slot, cycle + 1)
            self.current = None
        self.pixel_index = p + 1

    def check_lanes(self, cycle, token, p):
        dut = self.dut
        control = self.expect.controls(token.ctx, token.angle)
        word = int(dut.lane_ctl.value)
        even = int(dut.rd_even_addr.value)
        odd = int(dut.rd_odd_addr.value)
        lane_mask = (1 << LANE_BITS) - 1
        addr_mask = (1 << ADDR_BITS) - 1
        valid = control["valid"][p]
        weight = control["weight"][p]
        sample = control["sample"][p]
        frac = control["frac"][p]
        phase = control["phase"][p]
        for lane in range(LANES):
            field = (word >> (LANE_BITS * lane)) & lane_mask
            got_valid = field >> 39
            got_weight = field & 0xFFFF
            if got_valid != int(valid[lane]) or got_weight != int(weight[lane]):
                self.error(f"cycle {cycle}: ctx {token.ctx} angle {token.angle} pixel {p} lane "
                           f"{lane}: valid {got_valid} weight {got_weight}, expected "
                           f"{int(valid[lane])} {int(weight[lane])} (delay "
                           f"{int(control['delay'][p][lane])}, index {int(control['index'][p][lane])})")
                continue
            if not got_valid:
                continue
            self.lanes_checked += 1
            self.weights_checked += int(got_weight != 0)
            got_sample = (field >> 30) & 0x1FF
            got_frac = (field >> 26) & 0xF
            got_phase = (field >> 16) & 0x3FF
            got_even = (even >> (ADDR_BITS * lane)) & addr_mask
            got_odd = (odd >> (ADDR_BITS * lane)) & addr_mask
            n = int(sample[lane])
            expected = (n, int(frac[lane]), int(phase[lane]), (n + 1) >> 1, n >> 1)
            got = (got_sample, got_frac, got_phase, got_even, got_odd)
            if got != expected:
                self.error(f"cycle {cycle}: ctx {token.ctx} angle {token.angle} pixel {p} lane "
                           f"{lane}: sample/frac/phase/even/odd {got} expected {expected}")

    async def step(self):
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        self.monitor()
        self.drive()
        self.handshake()

    async def run_until_drained(self, limit=50000):
        for _ in range(limit):
            await self.step()
            done = (not self.queue and self.presented is None and self.current is None
                    and self.expect.position >= len(self.expect.items)
                    and self.pending_release is None)
            if done:
                for _ in range(OUTPUT_LATENCY + 4):
                    await self.step()
                return
        raise AssertionError(f"cycle watchdog: stream not drained after {limit} cycles "
                             f"({self.expect.position} of {len(self.expect.items)} tokens out)")

    def check_parity(self):
        for cycle, token in self.firing_starts:
            if cycle % 2:
                self.error(f"firing of ctx {token.ctx} angle {token.angle} started on odd cycle "
                           f"{cycle}")

    def gaps(self):
        # cycles from the last pixel of one firing to the first of the next
        result = []
        for (end, previous), (start, token) in zip(self.firing_ends, self.firing_starts[1:]):
            result.append((start - end, previous, token))
        return result

    def finish(self):
        self.check_parity()
        self.logger.info(f"{self.pixels_seen} pixels, {self.lanes_checked} valid lanes compared, "
                         f"{self.weights_checked} with a nonzero weight, {self.tags_seen} idle tags")
        assert not self.errors, f"{len(self.errors)} mismatches, first: {self.errors[0]}"


class DelayEnv(uvm_env):
    def build_phase(self):
        self.bench = Bench("bench", self)


class DelayTest(WatchedTest, uvm_test):
    """Base test: clock, reset, scenario, final checks."""

    def build_phase(self):
        self.env = DelayEnv("env", self)

    async def run_phase(self):
        self.raise_objection()
        bench = self.env.bench
        bench.dut.rst_n.value = 0
        cocotb.start_soon(Clock(bench.dut.clk, 10, unit="ns").start())
        await bench.reset(from_start=True)
        await self.scenario(bench)
        bench.finish()
        self.drop_objection()

    async def scenario(self, bench):
        raise NotImplementedError


@pyuvm.test()
class SingleFiring(DelayTest):
    """One context, one full firing on a 16x16 grid."""

    expected_cycles = 410

    async def scenario(self, bench):
        rng = random.Random(3)
        bench.configs[0] = imaging_config(rng, channels=32, angles=1)
        bench.apply_configs()
        bench.queue = group_tokens(0, bench.configs[0], slot_cycle())
        await bench.run_until_drained()
        assert bench.pixels_seen == 256
        assert bench.lanes_checked > 1000 and bench.weights_checked > 500


@pyuvm.test()
class BackToBack(DelayTest):
    """Three-angle groups of two contexts queued ahead: no bubble inside a group, parity kept."""

    expected_cycles = 2_460

    async def scenario(self, bench):
        rng = random.Random(4)
        bench.configs[2] = imaging_config(rng, channels=32, angles=3)
        bench.configs[5] = imaging_config(rng, channels=16, cols=16, rows=8, angles=3)
        bench.apply_configs()
        slots = slot_cycle()
        for ctx in [2, 5, 2, 5]:
            bench.queue += group_tokens(ctx, bench.configs[ctx], slots)
        await bench.run_until_drained()
        for gap, previous, token in bench.gaps():
            if token.first:
                bench.logger.info(f"group switch ctx {previous.ctx} -> {token.ctx}: {gap} cycles "
                                  f"from last pixel to first pixel")
                bench.group_gaps.append(gap)
                if gap >= 64:
                    bench.error(f"group switch took {gap} cycles")
            elif gap != 1:
                bench.error(f"bubble of {gap - 1} cycles inside a group (ctx {token.ctx})")
        assert bench.pixels_seen == 2 * 3 * 256 + 2 * 3 * 128
        assert bench.lanes_checked > 10000


@pyuvm.test()
class ContextSwitch(DelayTest):
    """Smallest groups (8x8, one angle) of four contexts queued ahead: switch cost per group."""

    expected_cycles = 1_020

    async def scenario(self, bench):
        rng = random.Random(11)
        for ctx in range(4):
            bench.configs[ctx] = imaging_config(rng, channels=16, cols=8, rows=8, angles=1)
        bench.apply_configs()
        slots = slot_cycle()
        for ctx in [0, 1, 2, 3, 0, 1, 2, 3]:
            bench.queue += group_tokens(ctx, bench.configs[ctx], slots)
        await bench.run_until_drained()
        gaps = [gap for gap, _, _ in bench.gaps()]
        bench.logger.info(f"group switch on 64-pixel groups: {gaps} cycles from last pixel to "
                          f"first pixel")
        for gap in gaps:
            if gap >= 64:
                bench.error(f"group switch took {gap} cycles")
        assert bench.pixels_seen == 8 * 64


@pyuvm.test()
class EmptyTokens(DelayTest):
    """Empty tokens give one idle tag each, also as the first or last of a group."""

    expected_cycles = 1_050

    async def scenario(self, bench):
        rng = random.Random(5)
        bench.configs[1] = imaging_config(rng, channels=16, cols=8, rows=8, angles=3)
        bench.configs[6] = imaging_config(rng, channels=32, cols=8, rows=16, angles=2)
        bench.apply_configs()
        slots = slot_cycle()
        bench.queue += group_tokens(1, bench.configs[1], slots, empty=(0,))
        bench.queue += group_tokens(6, bench.configs[6], slots, empty=(1,))
        bench.queue += group_tokens(1, bench.configs[1], slots, empty=(0, 1, 2))
        bench.queue += group_tokens(6, bench.configs[6], slots)
        bench.queue += group_tokens(1, bench.configs[1], slots, empty=(1,))
        await bench.run_until_drained()
        assert bench.tags_seen == 6


@pyuvm.test()
class PixelHold(DelayTest):
    """Random pixel_hold bursts and token gaps: the stream pauses and resumes exactly."""

    expected_cycles = 1_760

    async def scenario(self, bench):
        rng = random.Random(6)
        bench.configs[3] = imaging_config(rng, channels=32, angles=2)
        bench.configs[4] = imaging_config(rng, channels=16, cols=8, rows=8, angles=1)
        bench.apply_configs()
        bench.hold_rate = 0.08
        bench.hold_burst = 6
        bench.valid_rate = 0.5
        slots = slot_cycle()
        for ctx in [3, 4, 4, 3]:
            bench.queue += group_tokens(ctx, bench.configs[ctx], slots)
        await bench.run_until_drained()
        assert bench.lanes_checked > 5000
        held = sum(bench.hold_history.values())
        assert held > 50, "hold was hardly exercised"


@pyuvm.test()
class GeometryCorners(DelayTest):
    """Near field, wide offsets, steps of 31, one-row grids, 128 channels, sixteen angles."""

    expected_cycles = 2_250

    async def scenario(self, bench):
        rng = random.Random(7)
        near = acq.AcqConfig(channels=128, samples=384, cols=8, rows=8, grid_x0=-32768,
                             grid_z0=16, grid_dx=31, grid_dz=31, elem_x0=32767, elem_pitch=255,
                             fnum=255, demod_step=65535)
        near.angles = [acq.AngleEntry(-(1 << 23), (1 << 23) - 1, -(1 << 23))]
        near.window = [rng.randint(0, 65535) for _ in range(64)]
        close = acq.AcqConfig(channels=64, samples=384, cols=8, rows=8, grid_x0=-200,
                              grid_z0=16, grid_dx=31, grid_dz=1, elem_x0=-100, elem_pitch=3,
                              fnum=200, demod_step=1234)
        close.angles = [acq.AngleEntry(0, 40, 16)]
        close.window = [rng.randint(0, 65535) for _ in range(64)]
        one_row = imaging_config(rng, channels=32, cols=64, rows=1, angles=2)
        one_row.grid_dx = 31
        one_row.grid_x0 = -1000
        many = imaging_config(rng, channels=16, cols=8, rows=8, angles=16)
        far = acq.AcqConfig(channels=128, samples=384, cols=8, rows=8, grid_x0=32767 - 8 * 31,
                            grid_z0=65535 - 8 * 31, grid_dx=31, grid_dz=31, elem_x0=-32768,
                            elem_pitch=255, fnum=1, demod_step=777)
        far.angles = [acq.AngleEntry(-(1 << 23), -(1 << 23), -(1 << 23)),
                      acq.AngleEntry((1 << 23) - 1, -(1 << 23), (1 << 23) - 1)]
        far.window = [rng.randint(0, 65535) for _ in range(64)]
        late = imaging_config(rng, channels=48, cols=16, rows=8, angles=1)
        late.samples = 2
        for ctx, cfg in enumerate([near, close, one_row, many, far, late]):
            bench.configs[ctx] = cfg
        bench.configs[6] = random_config(rng)
        bench.configs[7] = random_config(rng)
        bench.apply_configs()
        slots = slot_cycle()
        for ctx in range(8):
            bench.queue += group_tokens(ctx, bench.configs[ctx], slots)
        await bench.run_until_drained()


def rounding_ties(cfg):
    # pixels and lanes whose squared distance is k(k+1), where rounding is closest to a tie
    x, z = acq.pixel_positions(cfg)
    lateral = x[:, None] - acq.element_positions(cfg, LANES)[None, :]
    square = lateral * lateral + (z * z)[:, None]
    root = acq.isqrt_array(square)
    ties = (root * (root + 1) == square)[:, :cfg.channels]
    return int(np.count_nonzero(ties)), int(np.count_nonzero(ties[:8]))


@pyuvm.test()
class RoundingTies(DelayTest):
    """Geometries with many squared distances of the form k(k+1), first row included."""

    expected_cycles = 670

    async def scenario(self, bench):
        rng = random.Random(13)
        for ctx, (z0, offset) in enumerate([(66, 157), (66, 223), (121, 138), (134, 154)]):
            cfg = acq.AcqConfig(channels=128, samples=384, cols=16, rows=8, grid_x0=offset,
                                grid_z0=z0, grid_dx=1, grid_dz=1, elem_x0=0, elem_pitch=1,
                                fnum=rng.randint(1, 255), demod_step=rng.randint(0, 65535))
            cfg.angles = [acq.AngleEntry(rng.randint(-3000, 0), rng.randint(-50, 50),
                                         rng.randint(0, 40))]
            cfg.window = [rng.randint(0, 65535) for _ in range(64)]
            bench.configs[ctx] = cfg
        total = 0
        first = 0
        for cfg in bench.configs[:4]:
            everywhere, start = rounding_ties(cfg)
            total += everywhere
            first += start
        bench.logger.info(f"{total} lane-pixels on a rounding tie, {first} of them in the first row")
        assert total >= 40 and first >= 4, "the geometries lost their ties"
        bench.apply_configs()
        slots = slot_cycle()
        for ctx in range(4):
            bench.queue += group_tokens(ctx, bench.configs[ctx], slots)
        await bench.run_until_drained()


@pyuvm.test()
class LongWalks(DelayTest):
    """The longest column (511 rows) and the widest row (504 columns) at the largest steps."""

    expected_cycles = 4_750

    async def scenario(self, bench):
        rng = random.Random(14)
        deep = acq.AcqConfig(channels=128, samples=384, cols=8, rows=511, grid_x0=-3000,
                             grid_z0=16, grid_dx=31, grid_dz=31, elem_x0=-1500, elem_pitch=20,
                             fnum=40, demod_step=rng.randint(0, 65535))
        deep.angles = [acq.AngleEntry(-(1 << 23), (1 << 23) - 1, -100)]
        wide = acq.AcqConfig(channels=128, samples=384, cols=504, rows=1, grid_x0=-32768,
                             grid_z0=600, grid_dx=31, grid_dz=31, elem_x0=-1000, elem_pitch=255,
                             fnum=90, demod_step=rng.randint(0, 65535))
        wide.angles = [acq.AngleEntry((1 << 23) - 1, -(1 << 23), 0)]
        for cfg in (deep, wide):
            cfg.window = [rng.randint(0, 65535) for _ in range(64)]
        bench.configs[0] = deep
        bench.configs[1] = wide
        bench.apply_configs()
        slots = slot_cycle()
        bench.queue += group_tokens(0, deep, slots)
        bench.queue += group_tokens(1, wide, slots)
        await bench.run_until_drained()
        assert bench.pixels_seen == 8 * 511 + 504
        assert bench.lanes_checked > 10000


@pyuvm.test()
class RandomContexts(DelayTest):
    """Random configurations over the register ranges, random order, holds and empty tokens."""

    expected_cycles = 3_030

    async def scenario(self, bench):
        rng = random.Random(8)
        for ctx in range(CONTEXTS):
            bench.configs[ctx] = random_config(rng) if ctx % 2 else imaging_config(
                rng, channels=rng.choice([16, 32]), cols=rng.choice([8, 16]),
                rows=rng.choice([4, 8]), angles=rng.randint(1, 3))
        bench.apply_configs()
        bench.hold_rate = 0.01
        bench.hold_burst = 40
        bench.valid_rate = 0.9
        slots = slot_cycle()
        for _ in range(14):
            ctx = rng.randrange(CONTEXTS)
            cfg = bench.configs[ctx]
            empty = tuple(a for a in range(cfg.angle_count) if rng.random() < 0.2)
            bench.queue += group_tokens(ctx, cfg, slots, empty=empty)
        await bench.run_until_drained(limit=80000)


@pyuvm.test()
class ResetMidWalk(DelayTest):
    """Reset in the middle of a walk, then a token in the first cycle after reset."""

    expected_cycles = 500

    async def scenario(self, bench):
        rng = random.Random(9)
        bench.configs[0] = imaging_config(rng, channels=32, angles=2)
        bench.configs[7] = imaging_config(rng, channels=16, cols=8, rows=8, angles=1)
        bench.apply_configs()
        slots = slot_cycle()
        bench.queue = group_tokens(0, bench.configs[0], slots)
        loading = 0
        for _ in range(30):
            await bench.step()
            loading += int(bench.dut.tbl_rd_valid.value)
        assert loading > 10 and bench.pixels_seen == 0, "first reset did not land in a load"
        await bench.reset(cycles=2)
        bench.queue = group_tokens(0, bench.configs[0], slots)
        for _ in range(250):
            await bench.step()
        assert bench.pixels_seen > 50, "second reset did not land in a walk"
        await bench.reset(cycles=3)
        bench.queue = group_tokens(7, bench.configs[7], slots)
        bench.presented = bench.queue.pop(0)
        bench.dut.token_valid.value = 1
        bench.dut.token.value = bench.presented.word()
        before = bench.pixels_seen
        await bench.run_until_drained()
        assert bench.pixels_seen - before == 64


@pyuvm.test()
class ModelAgainstGeometry(DelayTest):
    """The model delay against float64 distances: -1.5 < D - exact <= 0.5 in 1/16 sample."""

    expected_cycles = 10

    async def scenario(self, bench):
        rng = random.Random(10)
        worst_low = 0.0
        worst_high = 0.0
        checked = 0
        negative = 0
        beyond = 0
        near_field = 0
        for trial in range(60):
            cfg = random_config(rng, channels=rng.choice([16, 32, 64, 128]),
                                grid=rng.choice([(8, 8), (16, 4), (64, 1)]),
                                angles=rng.randint(1, 16))
            if trial % 4 == 0:
                cfg.grid_z0 = rng.randint(16, 40)
                cfg.grid_x0 = rng.choice([-32768, 32767 - 64 * 31])
            x, z = acq.pixel_positions(cfg)
            xe = acq.element_positions(cfg, LANES)
            exact_receive = np.hypot((x[:, None] - xe[None, :]).astype(np.float64),
                                     z[:, None].astype(np.float64))
            for entry in cfg.angles:
                control = acq.lane_controls(cfg, entry, LANES)
                exact = exact_receive + (control["transmit"].astype(np.float64) / 16.0)[:, None]
                error = control["delay"] - exact
                worst_low = min(worst_low, float(error.min()))
                worst_high = max(worst_high, float(error.max()))
                checked += error.size
                negative += int(np.count_nonzero(control["delay"] < 0))
                beyond += int(np.count_nonzero((control["delay"] >> 4) + 1 > cfg.samples - 1))
                near_field += int(np.count_nonzero(exact_receive > 8 * z[:, None]))
                lanes = np.arange(LANES)[None, :]
                n = control["delay"] >> 4
                valid = (lanes < cfg.channels) & (control["delay"] >= 0) & (n + 1 <= cfg.samples - 1)
                if not np.array_equal(valid, control["valid"]):
                    bench.error("model validity differs from the rule")
                if np.any((~control["valid"]) & (control["weight"] != 0)):
                    bench.error("invalid lane with a weight")
        bench.logger.info(f"{checked} delays, error range {worst_low:.4f} .. {worst_high:.4f}, "
                          f"{negative} negative, {beyond} beyond the record, {near_field} at more "
                          f"than 8 times the depth")
        if min(negative, beyond, near_field) < 1000:
            bench.error("the geometry check missed negative, late or near-field delays")
        if not (worst_low > -1.5 and worst_high <= 0.5):
            bench.error(f"model delay outside the bound: {worst_low} .. {worst_high}")
        if worst_low > -1.0 or worst_high < 0.3:
            bench.error("delay error range suspiciously narrow; the check may not be exercised")
        gain_ok = all((((1 << 20) * f) // z) == int(math.floor((1 << 20) * f / z))
                      for f in (1, 77, 255) for z in (16, 17, 1000, 81345))
        if not gain_ok:
            bench.error("gain rule check failed")
