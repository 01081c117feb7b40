import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from cycle_watchdog import watched
from velocity_model import CORR_BITS, PHASE_TOLERANCE, phase_error, signed

MASK = (1 << CORR_BITS) - 1
LIMIT = 1 << (CORR_BITS - 1)


def corner_values():
    values = [(0, 0), (1, 0), (-1, 0), (0, 1), (0, -1), (-1, -1), (1, 1), (-1, 1), (1, -1),
              (LIMIT - 1, 0), (-LIMIT, 0), (0, LIMIT - 1), (0, -LIMIT), (-LIMIT, -LIMIT), (LIMIT - 1, LIMIT - 1),
              (-LIMIT, 1), (-LIMIT, -1), (-LIMIT, LIMIT - 1), (LIMIT - 1, -LIMIT)]
    for shift in range(CORR_BITS - 1):
        a = 1 << shift
        values += [(a, a - 1), (-a, a), (-a, -1), (-a, 1), (a - 1, -a), (-a, -a), (3 * a // 2 or 1, -a)]
    return values


def random_value(rng):
    bits = rng.randint(1, CORR_BITS - 1)
    scale = 1 << bits
    re, im = rng.randint(-scale, scale - 1), rng.randint(-scale, scale - 1)
    if rng.random() < 0.2:
        # one component far below the other
        im >>= rng.randint(1, bits)
    if rng.random() < 0.5:
        re, im = im, re
    return re, im


async def reset(dut):
    dut.cancel.value = 0
    dut.in_valid.value = 0
    dut.in_re.value = 0
    dut.in_im.value = 0
    dut.in_tag.value = 0
    dut.rst_n.value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    await RisingEdge(dut.clk)
    for _ in range(3):
        await FallingEdge(dut.clk)
        assert int(dut.out_valid.value) == 0, "out_valid high in reset"
    dut.rst_n.value = 1


async def stream(dut, inputs, rng, cancel_at=None):
    """Feed inputs with random gaps and collect (cycle in, cycle out, phase) in order."""
    sent = []
    results = []
    cycle = 0
    pending = list(inputs)
    while pending or cycle < (sent[-1][0] if sent else 0) + 40:
        await FallingEdge(dut.clk)
        dut.in_valid.value = 0
        dut.cancel.value = int(cycle == cancel_at)
        if pending and cycle != cancel_at and rng.random() < 0.8:
            re, im = pending.pop(0)
            dut.in_valid.value = 1
            dut.in_re.value = re & MASK
            dut.in_im.value = im & MASK
            dut.in_tag.value = len(sent) & 1
            sent.append((cycle, re, im))
        await Timer(1, unit="ns")
        if int(dut.out_valid.value):
            results.append((cycle, signed(int(dut.out_phase.value), 16), int(dut.out_tag.value)))
        cycle += 1
        if cycle > 10 * len(inputs) + 400:
            raise AssertionError("cycle watchdog: CORDIC results")
    return sent, results


@cocotb.test()
@watched(75_300)
async def phase_accuracy(dut):
    """Corner values and 60,000 random R of every magnitude against atan2, within 2 LSB."""
    rng = random.Random(cocotb.RANDOM_SEED + 21)
    await reset(dut)
    inputs = corner_values() + [random_value(rng) for _ in range(60_000)]
    sent, results = await stream(dut, inputs, rng)
    assert len(results) == len(sent), f"{len(results)} results for {len(sent)} inputs"
    latencies = {out[0] - inp[0] for inp, out in zip(sent, results)}
    assert len(latencies) == 1, f"latency varies: {sorted(latencies)}"
    histogram = {}
    for index, ((_, re, im), (_, phase, tag)) in enumerate(zip(sent, results)):
        assert tag == index & 1, f"input {index}: tag {tag}"
        if re == 0 and im == 0:
            assert phase == 0, f"R = 0 gave {phase}"
            continue
        error = phase_error(phase, re, im)
        histogram[error] = histogram.get(error, 0) + 1
        assert abs(error) <= PHASE_TOLERANCE, f"R = ({re}, {im}) gave {phase}, {error} LSB from atan2"
    dut._log.info(f"latency {latencies.pop()} cycles, error histogram {dict(sorted(histogram.items()))}")


@cocotb.test()
@watched(610)
async def cancel_flushes(dut):
    """A cancel drops every result still in the pipeline and none taken after it."""
    rng = random.Random(cocotb.RANDOM_SEED + 22)
    await reset(dut)
    sent, results = await stream(dut, [(5, 7)], rng)
    latency = results[0][0] - sent[0][0]
    for cancel_at in (3, 30, 31, 50):
        sent, results = await stream(dut, [random_value(rng) for _ in range(80)], rng, cancel_at=cancel_at)
        kept = [entry for entry in sent if entry[0] + latency <= cancel_at or entry[0] > cancel_at]
        assert len(kept) < len(sent)
        assert len(results) == len(kept), f"cancel at {cancel_at}: {len(results)} results, {len(kept)} expected"
        for (cycle_in, re, im), (cycle_out, phase, _) in zip(kept, results):
            assert cycle_out - cycle_in == latency
            assert abs(phase_error(phase, re, im)) <= PHASE_TOLERANCE
