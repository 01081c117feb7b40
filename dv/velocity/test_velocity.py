import cmath
import math
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from cycle_watchdog import watched
from velocity_model import (PHASE_TOLERANCE, TILE_BEATS, TILE_PIXELS, BEAT_PIXELS, pack_beat, phase_error,
                            unpack_phases, velocity_beats)

FRAME_COUNTS = (1, 2, 7, 8, 32, 256)
TILE_LATENCY = 90
BANK_FREE_LATENCY = 69


def frame_set(rng, frames, kind):
    """frames x 64 samples of one tile."""
    if kind == "zero":
        return [[(0, 0)] * TILE_PIXELS for _ in range(frames)]
    if kind == "extreme":
        values = (32767, -32767, -32768, 0)
        return [[(rng.choice(values), rng.choice(values)) for _ in range(TILE_PIXELS)] for _ in range(frames)]
    if kind == "full":
        return [[(rng.randint(-32768, 32767), rng.randint(-32768, 32767)) for _ in range(TILE_PIXELS)]
                for _ in range(frames)]
    if kind == "small":
        scale = [1 << rng.randint(0, 15) for _ in range(TILE_PIXELS)]
        return [[(rng.randint(-scale[p], scale[p] - 1), rng.randint(-scale[p], scale[p] - 1))
                 for p in range(TILE_PIXELS)] for _ in range(frames)]
    # a rotating phasor per pixel with a little noise
    steps = [rng.uniform(-math.pi, math.pi) for _ in range(TILE_PIXELS)]
    amplitude = [rng.choice([30000, 3000, 300]) for _ in range(TILE_PIXELS)]
    tile = []
    for t in range(frames):
        row = []
        for p in range(TILE_PIXELS):
            value = amplitude[p] * cmath.exp(1j * steps[p] * t) + complex(rng.gauss(0, 2), rng.gauss(0, 2))
            row.append((max(-32768, min(32767, round(value.real))), max(-32768, min(32767, round(value.imag)))))
        tile.append(row)
    return tile


class Bench:
    """Sequencer and image sink around ysr_pd_velocity, one cycle per step."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.cycle = 0
        self.beats = []
        self.beat_cycles = []
        self.ready_rate = 1.0
        self.gap_rate = 0.0
        self.start_delay = 0
        self.queue = []
        self.waiting = None
        self.tile_ready_low = 0
        self.starts = 0
        self.max_error = 0
        self.cancel_now = False
        self.cancel_cycle = None

    def load(self, tiles):
        for index, frames in enumerate(tiles):
            for t, row in enumerate(frames):
                for beat in range(TILE_BEATS):
                    self.queue.append(dict(data=pack_beat(row[BEAT_PIXELS * beat:BEAT_PIXELS * (beat + 1)]),
                                           beat=beat, first=t == 0, last=t == len(frames) - 1,
                                           last_tile=index == len(tiles) - 1))

    def drive(self):
        dut = self.dut
        dut.sample_valid.value = 0
        dut.cancel.value = int(self.cancel_now)
        dut.velocity_ready.value = int(self.rng.random() < self.ready_rate)
        tile_ready = int(dut.tile_ready.value)
        if self.cancel_cycle is not None and self.cycle == self.cancel_cycle + 1:
            assert tile_ready, "tile_ready low in the cycle after a cancel"
        if self.waiting is not None:
            assert tile_ready, "tile_ready fell while a started tile waited for its first beat"
        if not tile_ready:
            self.tile_ready_low += 1
        if not self.queue:
            return
        beat = self.queue[0]
        if beat["first"] and beat["beat"] == 0:
            if self.waiting is None:
                if not tile_ready:
                    return
                # the sequencer may act on tile_ready some cycles before its first beat arrives
                self.waiting = self.rng.randint(0, self.start_delay)
            if self.waiting > 0:
                self.waiting -= 1
                return
            self.waiting = None
            self.starts += 1
        elif self.rng.random() < self.gap_rate:
            return
        self.queue.pop(0)
        dut.sample_valid.value = 1
        dut.sample_data.value = beat["data"]
        dut.sample_beat.value = beat["beat"]
        dut.sample_first_frame.value = int(beat["first"])
        dut.sample_last_frame.value = int(beat["last"])
        dut.sample_last_tile.value = int(beat["last_tile"])

    def sample(self):
        dut = self.dut
        valid = int(dut.velocity_valid.value)
        if self.cancel_now:
            assert not valid, "velocity_valid high in the cycle of a cancel"
        if valid and int(dut.velocity_ready.value):
            self.beats.append((int(dut.velocity_data.value), int(dut.velocity_last.value)))
            self.beat_cycles.append(self.cycle)

    async def step(self, count=1):
        for _ in range(count):
            await FallingEdge(self.dut.clk)
            self.drive()
            await Timer(1, unit="ns")
            self.sample()
            self.cycle += 1
            self.cancel_now = False

    async def run_until(self, until, limit, name):
        for _ in range(limit):
            await self.step()
            if until():
                return
        raise AssertionError(f"cycle watchdog: {name} within {limit} cycles")

    async def cancel(self, with_beat=False):
        # with_beat leaves the next beat of the old job in the cycle of the cancel
        if not with_beat:
            self.queue = []
        self.cancel_now = True
        self.cancel_cycle = self.cycle
        await self.step()
        self.queue = []
        self.waiting = None

    def check(self, tiles, received, label, partial=False):
        expected = velocity_beats(tiles)
        if partial:
            assert len(received) <= len(expected), f"{label}: {len(received)} beats, model {len(expected)}"
        else:
            assert len(received) == len(expected), f"{label}: {len(received)} beats, model {len(expected)}"
        for index, ((word, last), corr) in enumerate(zip(received, expected)):
            assert last == int(index == len(expected) - 1), f"{label}: beat {index} last {last}"
            phases = unpack_phases(word)
            if corr is None:
                assert word == 0, f"{label}: padding beat {index} not zero"
                continue
            for k, ((re, im), got) in enumerate(zip(corr, phases)):
                if re == 0 and im == 0:
                    assert got == 0, f"{label}: beat {index} pixel {k}: R = 0 gave {got}"
                    continue
                error = phase_error(got, re, im)
                self.max_error = max(self.max_error, abs(error))
                assert abs(error) <= PHASE_TOLERANCE, \
                    f"{label}: beat {index} pixel {k}: R = ({re}, {im}) gave {got}, {error} LSB from atan2"

    async def job(self, tiles, label, limit=None):
        self.beats = []
        self.load(tiles)
        expected = len(velocity_beats(tiles))
        frames = len(tiles[0])
        limit = limit or 4000 + len(tiles) * (frames * 4 * 4 + 400)
        await self.run_until(lambda: len(self.beats) >= expected and not self.queue, limit, f"{label} beats")
        await self.step(120)
        self.check(tiles, self.beats, label)
        return self.beats


async def reset(dut):
    for name in ("cancel", "sample_valid", "sample_data", "sample_beat", "sample_first_frame", "sample_last_frame",
                 "sample_last_tile", "velocity_ready"):
        getattr(dut, name).value = 0
    dut.rst_n.value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    await RisingEdge(dut.clk)
    for _ in range(3):
        await FallingEdge(dut.clk)
        assert int(dut.velocity_valid.value) == 0, "velocity_valid high in reset"
    dut.rst_n.value = 1
    await FallingEdge(dut.clk)
    assert int(dut.velocity_valid.value) == 0, "velocity_valid high in the first cycle after reset"
    assert int(dut.tile_ready.value) == 1, "tile_ready low after reset"


def tiles_of(rng, count, frames, kinds=("full", "small", "extreme", "steps", "zero")):
    return [frame_set(rng, frames, rng.choice(kinds)) for _ in range(count)]


@cocotb.test()
@watched(13_800)
async def random_jobs(dut):
    """Random tiles for every frame count, random pace, early tile starts and back-pressure."""
    rng = random.Random(cocotb.RANDOM_SEED + 1)
    await reset(dut)
    bench = Bench(dut, rng)
    total = 0
    for frames in FRAME_COUNTS:
        for count in ((1, 2, 3, 5) if frames <= 32 else (3,)):
            bench.ready_rate = rng.choice([1.0, 0.7, 0.3])
            bench.gap_rate = rng.choice([0.0, 0.3, 0.8])
            bench.start_delay = rng.choice([0, 3, 20])
            await bench.job(tiles_of(rng, count, frames), f"N {frames}, {count} tiles")
            total += count
    dut._log.info(f"{bench.starts} tiles, largest phase error {bench.max_error} LSB")
    assert bench.starts == total


@cocotb.test()
@watched(4_020)
async def extreme_samples(dut):
    """Full-scale samples: the largest |R| for N = 256, exact zero, axes and the wrap at pi."""
    rng = random.Random(cocotb.RANDOM_SEED + 2)
    await reset(dut)
    bench = Bench(dut, rng)
    frames = 256
    tiles = []
    # x = -32768(1 + i) every frame, so R = 255 * 2^31 on the real axis; alternating signs put it at pi
    constant = [[(-32768, -32768)] * TILE_PIXELS for _ in range(frames)]
    alternating = [[((-32768, -32768) if (t + p) % 2 else (32767, 32767)) for p in range(TILE_PIXELS)]
                   for t in range(frames)]
    tiles += [constant, alternating]
    tiles.append(frame_set(rng, frames, "extreme"))
    await bench.job(tiles, "extreme, N 256")
    for frames in (2, 7):
        await bench.job([frame_set(rng, frames, "extreme") for _ in range(3)], f"extreme, N {frames}")
    dut._log.info(f"largest phase error {bench.max_error} LSB")


def axis_tile(frames):
    """One pixel per case: R = 0 by cancellation, R on each axis, at pi and just either side of it."""
    def pair(second):
        # R = second when the first frame is 1 and the rest are zero
        return [(1, 0), second] + [(0, 0)] * (frames - 2)

    cases = [
        [(1, 0), (1, 0), (-1, 0)] + [(0, 0)] * (frames - 3),
        [(1000, 0)] * frames,
        [(1000 * (-1)**t, 0) for t in range(frames)],
        [[(1000, 0), (0, 1000), (-1000, 0), (0, -1000)][t % 4] for t in range(frames)],
        [[(1000, 0), (0, -1000), (-1000, 0), (0, 1000)][t % 4] for t in range(frames)],
        pair((-1000, 1)),
        pair((-1000, -1)),
        pair((-32768, 1)),
        pair((-32768, -1)),
        pair((-1, 0)),
        pair((0, 1)),
        pair((1, 1)),
        pair((-1, -1)),
        [(-1, -1), (-1, -1)] + [(0, 0)] * (frames - 2),
        pair((-32768, 0)),
        pair((0, -32768)),
    ]
    while len(cases) < TILE_PIXELS:
        cases.append([(0, 0)] * frames)
    return [[cases[p][t] for p in range(TILE_PIXELS)] for t in range(frames)]


@cocotb.test()
@watched(910)
async def special_phases(dut):
    """R exactly zero, R on each axis, at and next to pi, all-zero tiles and N = 1."""
    rng = random.Random(cocotb.RANDOM_SEED + 3)
    await reset(dut)
    bench = Bench(dut, rng)
    received = await bench.job([axis_tile(8)], "axes")
    phases = unpack_phases(received[0][0])
    wanted = [0, 0, -32768, 16384, -16384, 32758, -32758, -32768, -32768, -32768, 16384, 8192, -24576, 0, -32768,
              -16384]
    for k, want in enumerate(wanted):
        diff = (phases[k] - want + 32768) % 65536 - 32768
        assert abs(diff) <= PHASE_TOLERANCE, f"case {k}: phase {phases[k]}, wanted {want}"
    received = await bench.job([frame_set(rng, 8, "zero") for _ in range(3)], "all-zero tiles")
    assert all(word == 0 for word, _ in received)
    received = await bench.job(tiles_of(rng, 2, 1, kinds=("full", "extreme")), "N 1")
    assert all(word == 0 for word, _ in received)


@cocotb.test()
@watched(820)
async def phase_steps(dut):
    """x[t] = A exp(i t theta) gives v = theta 2^15 / pi."""
    rng = random.Random(cocotb.RANDOM_SEED + 4)
    await reset(dut)
    bench = Bench(dut, rng)
    worst = 0
    for frames in (2, 8, 32):
        thetas = [math.pi * (p - 32) / 32 for p in range(TILE_PIXELS)]
        thetas[0] = math.pi - 1e-4
        thetas[1] = -math.pi + 1e-4
        frames_data = [[(round(30000 * math.cos(theta * t)), round(30000 * math.sin(theta * t))) for theta in thetas]
                       for t in range(frames)]
        received = await bench.job([frames_data], f"steps, N {frames}")
        phases = unpack_phases(received[0][0]) + unpack_phases(received[1][0])
        for p, theta in enumerate(thetas):
            want = round(theta * 32768 / math.pi)
            diff = (phases[p] - want + 32768) % 65536 - 32768
            worst = max(worst, abs(diff))
            assert abs(diff) <= PHASE_TOLERANCE, f"N {frames} theta {theta}: phase {phases[p]}, wanted {want}"
    dut._log.info(f"phase steps within {worst} LSB of theta 2^15 / pi")


@cocotb.test()
@watched(880)
async def backpressure(dut):
    """A stalled image stream holds the banks, so tile_ready falls and the tiles wait."""
    rng = random.Random(cocotb.RANDOM_SEED + 5)
    await reset(dut)
    bench = Bench(dut, rng)
    tiles = tiles_of(rng, 6, 1)
    bench.ready_rate = 0.0
    bench.load(tiles)
    await bench.step(400)
    # two banks and two slots hold four tiles while nothing leaves
    assert bench.starts == 4, f"{bench.starts} tiles started against a stalled image stream"
    assert not int(dut.tile_ready.value)
    assert not bench.beats
    bench.ready_rate = 0.05
    await bench.run_until(lambda: len(bench.beats) == 12, 20_000, "beats under back-pressure")
    await bench.step(100)
    bench.check(tiles, bench.beats, "back-pressure")
    dut._log.info(f"tile_ready low for {bench.tile_ready_low} cycles")


@cocotb.test()
@watched(970)
async def tile_ready_behaviour(dut):
    """tile_ready after reset, after each first beat, while banks drain, and with an early-start sequencer."""
    rng = random.Random(cocotb.RANDOM_SEED + 6)
    await reset(dut)
    bench = Bench(dut, rng)
    bench.ready_rate = 1.0
    # full-rate N = 1 tiles: the second tile takes the other bank at once, the third waits for a drain
    tiles = tiles_of(rng, 4, 1)
    bench.load(tiles)
    seen = []
    for _ in range(12):
        await bench.step()
        seen.append(int(dut.tile_ready.value))
    assert bench.starts == 2, f"{bench.starts} tiles started in 12 cycles"
    assert seen[:5] == [1] * 5 and seen[5:] == [0] * 7, f"tile_ready {seen} with both banks in use"
    while not int(dut.tile_ready.value):
        await bench.step()
        assert bench.cycle < 200, "cycle watchdog: tile_ready after a drain"
    seen_rise = bench.cycle - 1
    await bench.run_until(lambda: len(bench.beats) == 8, 2000, "four tiles")
    await bench.step(50)
    bench.check(tiles, bench.beats, "full-rate N 1")
    # the first tile's last beat was sent in cycle 3
    assert bench.beat_cycles[0] - 3 == TILE_LATENCY, f"first velocity beat {bench.beat_cycles[0] - 3} cycles late"
    assert seen_rise - 3 == BANK_FREE_LATENCY, f"tile_ready rose {seen_rise - 3} cycles after the last beat"
    assert int(dut.tile_ready.value)
    # the sequencer sees tile_ready, then sends its first beat up to 40 cycles later
    bench.start_delay = 40
    bench.gap_rate = 0.5
    await bench.job(tiles_of(rng, 5, 8), "early start")


@cocotb.test()
@watched(1_190)
async def odd_tile_count(dut):
    """One and three tiles: two zero beats close the group and last falls on its fourth beat."""
    rng = random.Random(cocotb.RANDOM_SEED + 7)
    await reset(dut)
    bench = Bench(dut, rng)
    bench.ready_rate = 0.5
    for count in (1, 3, 1, 2):
        received = await bench.job(tiles_of(rng, count, 7, kinds=("full",)), f"{count} tiles")
        assert len(received) == 4 * ((count + 1) // 2)
        if count % 2:
            assert received[-2][0] == 0 and received[-1][0] == 0 and received[-1][1] == 1


@cocotb.test()
@watched(2_390)
async def cancel_mid_tile(dut):
    """A cancel while a tile arrives drops the job, and the next job's result is clean."""
    rng = random.Random(cocotb.RANDOM_SEED + 8)
    await reset(dut)
    bench = Bench(dut, rng)
    for frames, after, with_beat in ((8, 50, False), (32, 200, True), (2, 3, True), (1, 9, False), (7, 60, True)):
        bench.ready_rate = 0.6
        old = tiles_of(rng, 4, frames, kinds=("full", "steps"))
        bench.beats = []
        bench.load(old)
        await bench.step(after)
        await bench.cancel(with_beat)
        bench.check(old, bench.beats, "beats before the cancel", partial=True)
        await bench.job(tiles_of(rng, 3, frames), f"after cancel at cycle {after}, N {frames}")


@cocotb.test()
@watched(2_420)
async def cancel_mid_output(dut):
    """A cancel with beats waiting for ready and tiles in the CORDIC drops them all."""
    rng = random.Random(cocotb.RANDOM_SEED + 9)
    await reset(dut)
    bench = Bench(dut, rng)
    for hold in (0, 1, 3):
        old = tiles_of(rng, 5, 2)
        bench.beats = []
        bench.ready_rate = 0.0
        bench.load(old)
        await bench.run_until(lambda: int(dut.velocity_valid.value), 2000, "first velocity beat")
        bench.ready_rate = 1.0
        await bench.run_until(lambda: len(bench.beats) >= hold, 100, "beats before the cancel")
        bench.ready_rate = 0.0
        await bench.step(rng.randint(0, 30))
        taken = len(bench.beats)
        await bench.cancel()
        bench.ready_rate = 1.0
        await bench.step(300)
        assert len(bench.beats) == taken, f"{len(bench.beats) - taken} beats of the cancelled job after the cancel"
        await bench.job(tiles_of(rng, 3, 7), f"after cancel with {taken} beats taken")


@cocotb.test()
@watched(740)
async def reset_mid_traffic(dut):
    """A reset in the middle of a job, then a clean job."""
    rng = random.Random(cocotb.RANDOM_SEED + 10)
    await reset(dut)
    bench = Bench(dut, rng)
    bench.ready_rate = 0.5
    bench.load(tiles_of(rng, 4, 8))
    await bench.step(150)
    bench.queue = []
    bench.waiting = None
    dut.rst_n.value = 0
    await bench.step(3)
    assert not int(dut.velocity_valid.value), "velocity_valid high in reset"
    dut.rst_n.value = 1
    await bench.step()
    assert int(dut.tile_ready.value), "tile_ready low after reset"
    before = len(bench.beats)
    await bench.step(200)
    assert len(bench.beats) == before, "beats after reset with no job"
    await bench.job(tiles_of(rng, 3, 8), "after reset")
