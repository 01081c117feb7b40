import random
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent / "svd"))

import cocotb  # noqa: E402
from cocotb.clock import Clock  # noqa: E402
from cocotb.triggers import FallingEdge  # noqa: E402

from cycle_watchdog import watched  # noqa: E402
from svd_models import COEF_BITS, GRAM_BITS, pack_pair, unpack_pair  # noqa: E402

PIXELS = 64
MODE_GRAM = 0
MODE_PROJECT = 1
MODE_RECONSTRUCT = 2
SUM_LATENCY = 12
ACC_LATENCY = 6
SAMPLE_BITS = 16

PIXEL_EXTREMES = [-32768, -32767, 32767, 0, -1, 1]
VECTOR_EXTREMES = [-32767, 32767, 0, -1, 1]
COEF_EXTREMES = [-(1 << 23), -(1 << 23) + 1, (1 << 23) - 1, 0, -1, 1]


def wrap(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def draw(rng, low, high, extremes, extreme_share):
    return rng.choice(extremes) if rng.random() < extreme_share else rng.randint(low, high)


def complex_product(a, b):
    return a[0] * b[0] - a[1] * b[1], a[0] * b[1] + a[1] * b[0]


class Frame:
    """One input of the array and what the model expects from it."""

    def __init__(self, mode, first, row, held, coef, coef_row, vector):
        self.mode = mode
        self.first = first
        self.row = row
        self.held = held
        self.coef = coef
        self.coef_row = coef_row
        self.vector = vector

    def terms(self):
        # per set and pixel, the complex term that enters the accumulators or the tree
        result = []
        for s in range(2):
            if self.mode == MODE_GRAM:
                result.append([complex_product(self.row[p], (self.held[s][p][0], -self.held[s][p][1]))
                               for p in range(PIXELS)])
            elif self.mode == MODE_PROJECT:
                result.append([complex_product(self.row[p], self.coef[s]) for p in range(PIXELS)])
            else:
                conj = (self.vector[s][0], -self.vector[s][1])
                result.append([complex_product(self.coef_row[p], conj) for p in range(PIXELS)])
        return result


def random_frame(rng, mode, first, extreme_share):
    def pixel():
        return (draw(rng, -32768, 32767, PIXEL_EXTREMES, extreme_share),
                draw(rng, -32768, 32767, PIXEL_EXTREMES, extreme_share))

    def coefficient():
        bound = 1 << 23
        return (draw(rng, -bound, bound - 1, COEF_EXTREMES, extreme_share),
                draw(rng, -bound, bound - 1, COEF_EXTREMES, extreme_share))

    def vector():
        return (draw(rng, -32767, 32767, VECTOR_EXTREMES, extreme_share),
                draw(rng, -32767, 32767, VECTOR_EXTREMES, extreme_share))

    return Frame(mode, first,
                 row=[pixel() for _ in range(PIXELS)],
                 held=[[pixel() for _ in range(PIXELS)] for _ in range(2)],
                 coef=[coefficient() for _ in range(2)],
                 coef_row=[coefficient() for _ in range(PIXELS)],
                 vector=[vector() for _ in range(2)])


def drive(dut, frame):
    if frame is None:
        dut.in_valid.value = 0
        return
    dut.in_valid.value = 1
    dut.mode.value = frame.mode
    dut.in_first.value = int(frame.first)
    for p in range(PIXELS):
        dut.row[p].value = pack_pair(*frame.row[p], SAMPLE_BITS)
        dut.coef_row[p].value = pack_pair(*frame.coef_row[p], COEF_BITS)
        for s in range(2):
            dut.held[s][p].value = pack_pair(*frame.held[s][p], SAMPLE_BITS)
    for s in range(2):
        dut.coef[s].value = pack_pair(*frame.coef[s], COEF_BITS)
        dut.vector[s].value = pack_pair(*frame.vector[s], SAMPLE_BITS)


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    dut.in_valid.value = 0
    dut.in_first.value = 0
    dut.mode.value = MODE_GRAM
    dut.rst_n.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await FallingEdge(dut.clk)


async def run_stream(dut, frames):
    """Drives frames (None is an idle cycle) and checks every Gram sum and every accumulator."""
    accumulators = None
    applied = 0
    gram_due = []
    gram_checked = 0
    acc_checks = 0
    cycle = 0
    while cycle < len(frames) + SUM_LATENCY + 2:
        await FallingEdge(dut.clk)

        # accumulators hold every accumulating frame driven ACC_LATENCY cycles ago or earlier
        while applied < len(frames) and applied <= cycle - ACC_LATENCY:
            frame = frames[applied]
            if frame is not None and frame.mode != MODE_GRAM:
                terms = frame.terms()
                if frame.first or accumulators is None:
                    assert frame.first, "the stream must open a pass before accumulating"
                    accumulators = [[(0, 0)] * PIXELS for _ in range(2)]
                accumulators = [[(wrap(accumulators[s][p][0] + terms[s][p][0], GRAM_BITS),
                                  wrap(accumulators[s][p][1] + terms[s][p][1], GRAM_BITS))
                                 for p in range(PIXELS)] for s in range(2)]
            applied += 1
        if accumulators is not None:
            for s in range(2):
                for p in range(PIXELS):
                    got = unpack_pair(int(dut.acc[s][p].value), GRAM_BITS)
                    assert got == accumulators[s][p], \
                        f"cycle {cycle}: acc[{s}][{p}] is {got}, model {accumulators[s][p]}"
            acc_checks += 1

        if int(dut.sum_valid.value):
            assert gram_due, f"cycle {cycle}: a Gram sum without a Gram frame"
            due_cycle, expected = gram_due.pop(0)
            assert cycle == due_cycle, f"Gram sum at cycle {cycle}, due at {due_cycle}"
            for s in range(2):
                got = (int(dut.sum_re[s].value.to_signed()), int(dut.sum_im[s].value.to_signed()))
                assert got == expected[s], f"cycle {cycle}: Gram sum {s} is {got}, model {expected[s]}"
            gram_checked += 1

        frame = frames[cycle] if cycle < len(frames) else None
        drive(dut, frame)
        if frame is not None and frame.mode == MODE_GRAM:
            terms = frame.terms()
            gram_due.append((cycle + SUM_LATENCY,
                             [(sum(t[0] for t in terms[s]), sum(t[1] for t in terms[s])) for s in range(2)]))
        cycle += 1

    assert not gram_due, f"{len(gram_due)} Gram sums never came"
    return gram_checked, acc_checks


def pass_stream(rng, modes, passes, extreme_share, idle_share=0.2, gram_share=0.0):
    """Passes of random length, each opened by a first flag, with idle cycles and Gram frames between frames."""
    frames = []
    for _ in range(passes):
        mode = rng.choice(modes)
        for index in range(rng.randint(1, 9)):
            while rng.random() < idle_share:
                frames.append(None)
            if gram_share and rng.random() < gram_share:
                frames.append(random_frame(rng, MODE_GRAM, False, extreme_share))
            frames.append(random_frame(rng, mode, index == 0, extreme_share))
    return frames


@cocotb.test()
@watched(130)
async def reconstruct_exact(dut):
    """Reconstruction passes back to back, with first flags in mid-stream and full-scale operands."""
    rng = random.Random(11)
    await start(dut)
    frames = pass_stream(rng, [MODE_RECONSTRUCT], passes=14, extreme_share=0.3)
    _, checks = await run_stream(dut, frames)
    dut._log.info(f"{sum(f is not None for f in frames)} frames, accumulators checked in {checks} cycles")


@cocotb.test()
@watched(100)
async def reconstruct_full_scale(dut):
    """Every pixel coefficient and vector component at an extreme, summed over long passes."""
    rng = random.Random(12)
    await start(dut)
    frames = []
    for _ in range(3):
        length = rng.randint(20, 30)
        for index in range(length):
            frame = random_frame(rng, MODE_RECONSTRUCT, index == 0, extreme_share=1.0)
            corner = [(-(1 << 23), -(1 << 23)), ((1 << 23) - 1, (1 << 23) - 1), (-(1 << 23), (1 << 23) - 1)]
            frame.coef_row = [rng.choice(corner) for _ in range(PIXELS)]
            frame.vector = [rng.choice([(-32767, 32767), (32767, -32767), (-32767, -32767)]) for _ in range(2)]
            frames.append(frame)
    await run_stream(dut, frames)


@cocotb.test()
@watched(110)
async def modes_mixed(dut):
    """Gram, projection and reconstruction frames interleaved: Gram sums and accumulators stay exact."""
    rng = random.Random(13)
    await start(dut)
    frames = pass_stream(rng, [MODE_PROJECT, MODE_RECONSTRUCT], passes=12, extreme_share=0.2, gram_share=0.4)
    grams, _ = await run_stream(dut, frames)
    assert grams > 10, f"only {grams} Gram sums were checked"


@cocotb.test()
@watched(70)
async def gram_and_projection_exact(dut):
    """Gram and projection modes alone, with extreme pixels, held rows and coefficients."""
    rng = random.Random(14)
    await start(dut)
    frames = [random_frame(rng, MODE_GRAM, False, extreme_share=0.5) for _ in range(12)]
    frames += [None] * 3
    frames += pass_stream(rng, [MODE_PROJECT], passes=6, extreme_share=0.5)
    grams, _ = await run_stream(dut, frames)
    assert grams == 12
