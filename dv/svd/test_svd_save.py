import random
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
for path in (HERE, HERE.parent):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

import cocotb  # noqa: E402
from cocotb.triggers import FallingEdge, Timer  # noqa: E402

from cycle_watchdog import watched  # noqa: E402
from save_bench import RandomReady, random_header, reset, run  # noqa: E402
from svd_models import save_block_beats, save_chunks, save_image, solver_state_value  # noqa: E402

INPUTS = ("start", "stop", "cancel", "job_ctx", "job_first_frame", "job_frames", "held_state", "block_valid",
          "block_data", "block_last", "save_ready")

BEAT_MASK = (1 << 512) - 1


class Solver:
    """Store blocks of the held solver, with random valid."""

    def __init__(self, dut, rng, beats, rate):
        self.dut = dut
        self.rng = rng
        self.beats = list(beats)
        self.rate = rate
        self.valid = 0

    def drive(self, cycle):
        self.valid = int(bool(self.beats) and self.rng.random() < self.rate)
        self.dut.block_valid.value = self.valid
        self.dut.block_data.value = self.beats[0] if self.beats else 0
        self.dut.block_last.value = int(len(self.beats) == 1)

    def sample(self, cycle):
        if self.valid and int(self.dut.block_ready.value):
            self.beats.pop(0)


class Dma(RandomReady):
    """Save stream sink with random ready; checks the start pulse, the beat hold and the abort."""

    def __init__(self, dut, rng, rate):
        super().__init__(dut, rng, rate, "save_ready")
        self.saves = []
        self.aborts = []
        self.open = None
        self.waiting = None

    def sample(self, cycle):
        dut = self.dut
        valid = int(dut.save_valid.value)
        value = int(dut.save_beat.value)
        if self.waiting is not None:
            assert valid and value == self.waiting, "save beat changed while it waited"
        self.waiting = value if valid and not self.ready else None
        if int(dut.save_start_valid.value):
            assert self.open is None, "save started while another is open"
            assert not valid, "beat in the cycle of the start"
            self.open = dict(ctx=int(dut.save_start_ctx.value), beats=[], start=cycle)
        if int(dut.save_abort_valid.value):
            assert not valid, "beat in the cycle of the abort"
            self.aborts.append(dict(ctx=int(dut.save_abort_ctx.value), save=self.open))
            self.open = None
            self.waiting = None
        elif valid and self.ready:
            assert self.open is not None, "save beat without a start"
            last = value & 1
            data = (value >> 1) & BEAT_MASK
            ctx = value >> 513
            assert ctx == self.open["ctx"]
            self.open["beats"].append(data)
            if last:
                self.open["end"] = cycle
                self.saves.append(self.open)
                self.open = None


def quiet_in_reset(dut):
    assert int(dut.save_valid.value) == 0 and int(dut.save_start_valid.value) == 0


class Starter:
    """One start pulse with the job and the held registers, which are cleared after it."""

    def __init__(self, dut, ctx, frames, fields):
        self.dut = dut
        self.job = (ctx, frames, fields["ensemble"], solver_state_value(fields))
        self.cycles = 0

    def drive(self, cycle):
        dut = self.dut
        first = self.cycles == 0
        ctx, frames, ensemble, held = self.job if first else (0, 0, 0, 0)
        dut.job_ctx.value = ctx
        dut.job_frames.value = frames
        dut.job_first_frame.value = ensemble
        dut.held_state.value = held
        dut.start.value = int(first)
        self.cycles += 1

    def sample(self, cycle):
        pass


@cocotb.test()
@watched(270)
async def save_framing(dut):
    # header, blocks and padding for every padding count, against random valid and ready
    rng = random.Random(11)
    await reset(dut, INPUTS, quiet_in_reset)
    dma = Dma(dut, rng, 0.6)
    counts = {"cycle": 0}
    for frames, ctx in ((8, 1), (9, 7), (16, 3), (2, 5), (13, 0)):
        fields = random_header(rng, ctx, frames)
        blocks = [rng.getrandbits(512) for _ in range(save_block_beats(frames))]
        solver = Solver(dut, rng, blocks, 0.7)
        starter = Starter(dut, ctx, frames, fields)
        done = len(dma.saves) + 1
        await run(dut, [starter, solver, dma], lambda: len(dma.saves) == done, 1_000, counts)
        expected = save_image(fields, blocks)
        got = dma.saves[-1]
        assert got["ctx"] == ctx
        assert len(expected) == 4 * save_chunks(frames)
        assert len(got["beats"]) == len(expected), f"N = {frames}: {len(got['beats'])} beats, {len(expected)} expected"
        for index, (beat, want) in enumerate(zip(got["beats"], expected)):
            assert beat == want, f"N = {frames}: beat {index} differs"
        assert not solver.beats
    assert not dma.aborts


@cocotb.test()
@watched(100)
async def save_abort_flushes(dut):
    # a stop in mid-save ends the stream at once, the next save is whole
    rng = random.Random(12)
    await reset(dut, INPUTS, quiet_in_reset)
    dma = Dma(dut, rng, 0.3)
    counts = {"cycle": 0}
    frames, ctx = 16, 6
    fields = random_header(rng, ctx, frames)
    solver = Solver(dut, rng, [rng.getrandbits(512) for _ in range(save_block_beats(frames))], 1.0)
    starter = Starter(dut, ctx, frames, fields)
    await run(dut, [starter, solver, dma], lambda: dma.open is not None and len(dma.open["beats"]) >= 6, 200, counts)
    assert int(dut.save_valid.value), "no beat waiting at the stop"
    await FallingEdge(dut.clk)
    dut.stop.value = 1
    await FallingEdge(dut.clk)
    dut.stop.value = 0
    await Timer(1, unit="ns")
    assert int(dut.save_abort_valid.value) == 1 and int(dut.save_abort_ctx.value) == ctx
    assert int(dut.save_valid.value) == 0
    for _ in range(20):
        await FallingEdge(dut.clk)
        assert int(dut.save_valid.value) == 0 and int(dut.block_ready.value) == 0, "stream went on after the stop"
    dma.open = None
    frames, ctx = 8, 2
    fields = random_header(rng, ctx, frames)
    blocks = [rng.getrandbits(512) for _ in range(save_block_beats(frames))]
    solver = Solver(dut, rng, blocks, 0.8)
    starter = Starter(dut, ctx, frames, fields)
    await run(dut, [starter, solver, dma], lambda: len(dma.saves) == 1, 400, counts)
    assert dma.saves[0]["beats"] == save_image(fields, blocks)
