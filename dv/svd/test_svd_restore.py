import random
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
for path in (HERE, HERE.parent):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

import cocotb  # noqa: E402
from cocotb.triggers import FallingEdge  # noqa: E402

from cycle_watchdog import watched  # noqa: E402
from save_bench import RandomReady, random_header, reset, run  # noqa: E402
from svd_models import save_block_beats, save_image, solver_state_fields  # noqa: E402

INPUTS = ("start", "cancel", "job_ctx", "job_first_frame", "job_frames", "resume_sweeps", "in_valid", "in_data",
          "out_ready")


class Source:
    """Restore stream as the Gram unit gives it, with random valid."""

    def __init__(self, dut, rng, beats, rate):
        self.dut = dut
        self.rng = rng
        self.beats = list(beats)
        self.rate = rate
        self.valid = 0
        self.stuck = False

    def drive(self, cycle):
        if not self.stuck:
            self.valid = int(bool(self.beats) and self.rng.random() < self.rate)
        self.dut.in_valid.value = self.valid
        self.dut.in_data.value = self.beats[0] if self.beats else 0

    def sample(self, cycle):
        taken = self.valid and int(self.dut.in_ready.value)
        self.stuck = self.valid and not taken
        if taken:
            self.beats.pop(0)


class Solver(RandomReady):
    def __init__(self, dut, rng, rate):
        super().__init__(dut, rng, rate, "out_ready")
        self.beats = []
        self.ok = []
        self.bad = []
        self.kills = []

    def sample(self, cycle):
        dut = self.dut
        if int(dut.header_ok.value):
            self.ok.append(solver_state_fields(int(dut.start_state.value)))
        if int(dut.out_valid.value) and self.ready:
            assert self.ok, "block beat before the header was accepted"
            self.beats.append(int(dut.out_data.value))
        if int(dut.header_bad.value):
            self.bad.append(cycle)
        if int(dut.header_kill_valid.value):
            self.kills.append((cycle, int(dut.header_kill_ctx.value)))


async def start(dut, ctx, first_frame, frames, sweeps):
    await FallingEdge(dut.clk)
    dut.job_ctx.value = ctx
    dut.job_first_frame.value = first_frame
    dut.job_frames.value = frames
    dut.resume_sweeps.value = sweeps
    dut.in_valid.value = 0
    dut.start.value = 1
    await FallingEdge(dut.clk)
    dut.start.value = 0


def progress(dut):
    return f"state {dut.state_q.value}, {int(dut.forwarded_q.value)} of {int(dut.beats_q.value)} beats forwarded"


@cocotb.test()
@watched(200)
async def restore_header_accepted(dut):
    # the header is taken off, the block beats go to the solver and the padding is dropped
    rng = random.Random(21)
    await reset(dut, INPUTS)
    counts = {"cycle": 0}
    for frames, ctx in ((8, 4), (11, 1), (16, 7)):
        record = random_header(rng, ctx, frames)
        blocks = [rng.getrandbits(512) for _ in range(save_block_beats(frames))]
        image = save_image(record, blocks)
        # the padding of an image as the memory holds it need not be zero
        image[4 + len(blocks):] = [rng.getrandbits(512) for _ in image[4 + len(blocks):]]
        source = Source(dut, rng, image, 0.8)
        solver = Solver(dut, rng, 0.6)
        await start(dut, ctx, record["ensemble"], frames, record["sweeps"])
        await run(dut, [source, solver], lambda: not source.beats, 400, counts, progress)
        assert len(solver.ok) == 1 and not solver.bad and not solver.kills
        state = solver.ok[0]
        for name in ("sweeps", "trace", "skip_level", "stop_level", "steps", "skips", "equal"):
            assert state[name] == record[name], f"start_state.{name} {state[name]:#x}, header {record[name]:#x}"
        assert solver.beats == blocks, f"N = {frames}: block beats differ"


@cocotb.test()
@watched(130)
async def restore_header_mismatch(dut):
    # each compared word, changed in one bit anywhere in its 32 bits, refuses the restore and asks for a kill
    rng = random.Random(22)
    await reset(dut, INPUTS)
    counts = {"cycle": 0}
    cases = [("context", 1 << 3), ("context", 1), ("ensemble", 1 << 31), ("frames", 1 << 20), ("sweeps", 1 << 5),
             ("sweeps", 1)]
    for field, flip in cases:
        frames, ctx = 8, rng.randrange(8)
        record = random_header(rng, ctx, frames)
        stored = dict(record)
        stored[field] ^= flip
        image = save_image(stored, [rng.getrandbits(512) for _ in range(save_block_beats(frames))])
        source = Source(dut, rng, image, 1.0)
        solver = Solver(dut, rng, 1.0)
        await start(dut, ctx, record["ensemble"], frames, record["sweeps"])
        await run(dut, [source, solver], lambda: solver.kills, 40, counts, progress)
        assert not solver.ok and len(solver.bad) == 1, f"{field}: no refusal"
        assert solver.kills == [(solver.bad[0] + 1, ctx)]
        for _ in range(10):
            await FallingEdge(dut.clk)
            assert int(dut.out_valid.value) == 0 and int(dut.in_ready.value) == 0
        await FallingEdge(dut.clk)
        dut.cancel.value = 1
        await FallingEdge(dut.clk)
        dut.cancel.value = 0
