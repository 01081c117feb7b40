import numpy as np
import cocotb

from cutoff_bench import Bench, Case, cover_case, random_vectors, scene_case, vectors_case
from cycle_watchdog import watched
from ysr_model import cutoff
from ysr_model.cutoff import Adapt

# cycles of the pass beyond ceil((LO_MAX - LO + 1) / 2) x N + Lv, and of the scan beyond N + Le, from the
# cycle counts of the cutoff unit's design description
PASS_LATENCY = 27
SCAN_LATENCY = 5


def full_adapt(lo_max, clutter_depth=96, threshold=3000, floor_depth=320, noise_margin=24):
    return Adapt(depth=True, doppler=True, floor=True, lo_max=lo_max, clutter_depth=clutter_depth,
                 floor_depth=floor_depth, noise_margin=noise_margin, doppler_threshold=threshold)


def bits_case(eig_bits, v_re, v_im, lo_bound, hi_bound, adapt, name):
    return Case(len(eig_bits), lo_bound, hi_bound, adapt, [int(bits) & 0xFFFFFFFF for bits in eig_bits],
                np.asarray(v_re, dtype=np.int64), np.asarray(v_im, dtype=np.int64), name)


def random_case(rng, name, frames=None):
    frames = frames or int(rng.choice([2, 3, 5, 8, 16, 17, 32, 40, 64]))
    hi_bound = int(rng.integers(1, frames + 1))
    lo_bound = int(rng.integers(0, hi_bound))
    lo_max = int(rng.integers(lo_bound, hi_bound))
    enables = int(rng.integers(1, 8))
    adapt = Adapt(depth=bool(enables & 1), doppler=bool(enables & 2), floor=bool(enables & 4), lo_max=lo_max,
                  clutter_depth=int(rng.choice([0, 16, 64, 200, 4095, int(rng.integers(0, 400))])),
                  floor_depth=int(rng.integers(0, 321)), noise_margin=int(rng.choice([0, 8, 40, int(rng.integers(0, 4096))])),
                  doppler_threshold=int(rng.choice([0, 1000, 3000, 20000, 32767, 32768, int(rng.integers(0, 65536))])))
    if rng.random() < 0.5:
        return scene_case(rng, frames, lo_bound, hi_bound, adapt, name,
                          clutter_rank=int(rng.integers(1, min(4, frames) + 1)),
                          blood_rank=int(rng.integers(0, frames // 2 + 1)), blood_db=float(rng.choice([30.0, 50.0])))
    values = np.sort(10.0 ** rng.uniform(-3, 9, frames) * rng.choice([1, 1, 1, -1], frames))[::-1]
    return vectors_case(values, random_vectors(rng, frames), lo_bound, hi_bound, adapt, name)


async def start(dut, seed, **latency):
    bench = Bench(dut, np.random.default_rng(seed), **latency)
    await bench.reset()
    return bench


async def run_and_check(bench, case, **options):
    outcome = await bench.run(case, **options)
    bench.check(case, outcome)
    return outcome


@cocotb.test()
@watched(340)
async def lo_at_lo_max(dut):
    bench = await start(dut, 1)
    rng = bench.rng
    for lo in (0, 3, 7):
        case = scene_case(rng, 16, lo, 12, full_adapt(lo), f"LO = LO_MAX = {lo}", clutter_rank=2)
        outcome = await run_and_check(bench, case)
        if outcome.lo != lo:
            bench.errors.append(f"{case.name}: lo {outcome.lo}")
    bench.finish("lo_at_lo_max")


@cocotb.test()
@watched(5_390)
async def lo_max_last_frame(dut):
    bench = await start(dut, 2)
    rng = bench.rng
    for frames, lo in ((16, 0), (16, 1), (9, 2), (64, 5)):
        adapt = full_adapt(frames - 1, clutter_depth=4095, threshold=40000)
        case = scene_case(rng, frames, lo, frames, adapt, f"N = {frames}, LO = {lo}, LO_MAX = N - 1", clutter_rank=1)
        await run_and_check(bench, case)
        adapt = full_adapt(frames - 1)
        case = scene_case(rng, frames, lo, frames, adapt, f"N = {frames}, LO = {lo}, scene", clutter_rank=2)
        await run_and_check(bench, case)
    bench.finish("lo_max_last_frame")


@cocotb.test()
@watched(870)
async def two_frames(dut):
    bench = await start(dut, 3)
    rng = bench.rng
    for index in range(12):
        enables = index % 7 + 1
        adapt = Adapt(depth=bool(enables & 1), doppler=bool(enables & 2), floor=bool(enables & 4), lo_max=index % 2,
                      clutter_depth=int(rng.integers(0, 300)), noise_margin=int(rng.integers(0, 64)),
                      floor_depth=int(rng.integers(0, 321)), doppler_threshold=int(rng.integers(0, 32769)))
        values = np.sort(10.0 ** rng.uniform(-2, 6, 2))[::-1]
        case = vectors_case(values, random_vectors(rng, 2), 0, 2, adapt, f"N = 2, case {index}")
        await run_and_check(bench, case)
    bench.finish("two_frames")


@cocotb.test()
@watched(1_100)
async def tied_and_repeated_eigenvalues(dut):
    bench = await start(dut, 4)
    rng = bench.rng
    frames = 12
    one = 0x3F800000
    # ties at the depth threshold: codes 2032, 2032, 2016 (half), 2016, ...
    bits = [0x40000000, 0x40000000, one, one, one, 0x3F000000, 0x3F000000, 0x3E800000, 0x3E800000, 0x3E800000,
            0x3E000000, 0x3E000000]
    vectors = random_vectors(rng, frames)
    v_re, v_im = cutoff.vector_16(vectors)
    for depth in (0, 15, 16, 17, 32, 48):
        adapt = Adapt(depth=True, floor=True, lo_max=8, clutter_depth=depth, floor_depth=64, noise_margin=16)
        await run_and_check(bench, bits_case(bits, v_re, v_im, 1, 11, adapt, f"ties, depth {depth}"))
    values = np.array([9.0, 9.0, 9.0, 9.0, 2.0, 2.0, 2.0, 2.0, 0.5, 0.5, 0.5, 0.5])
    for adapt in (full_adapt(6, clutter_depth=40, noise_margin=0), full_adapt(6, clutter_depth=41, noise_margin=2)):
        case = vectors_case(values, random_vectors(rng, frames), 0, 12, adapt, "repeated eigenvalues")
        await run_and_check(bench, case)
    bench.finish("tied_and_repeated_eigenvalues")


@cocotb.test()
@watched(710)
async def negative_and_subnormal(dut):
    bench = await start(dut, 5)
    rng = bench.rng
    frames = 10
    bits = [0x49000000, 0x00000001, 0x807FFFFF, 0xBF800000, 0x00000000, 0x80000000, 0x007FFFFF, 0x00800000,
            0xC9000000, 0x3F800000]
    v_re, v_im = cutoff.vector_16(random_vectors(rng, frames))
    for depth, margin, floor_depth in ((0, 0, 0), (1, 0, 320), (4095, 4095, 0), (2000, 16, 8)):
        adapt = Adapt(depth=True, floor=True, lo_max=6, clutter_depth=depth, floor_depth=floor_depth,
                      noise_margin=margin)
        await run_and_check(bench, bits_case(bits, v_re, v_im, 1, 10, adapt, f"negative, depth {depth}"))
    # a negative lambda_0 puts every code at 0
    bits = [0xC0000000] + bits[1:]
    adapt = Adapt(depth=True, floor=True, lo_max=6, clutter_depth=1, floor_depth=320, noise_margin=0)
    await run_and_check(bench, bits_case(bits, v_re, v_im, 1, 10, adapt, "negative lambda_0"))
    # infinite and NaN eigenvalues follow the bit rule as well
    bits = [0x7F800000, 0x7FC00000, 0x7F7FFFFF] + [0x3F800000] * 7
    adapt = Adapt(depth=True, floor=True, lo_max=6, clutter_depth=1, floor_depth=320, noise_margin=0)
    await run_and_check(bench, bits_case(bits, v_re, v_im, 0, 10, adapt, "infinite and NaN"))
    bench.finish("negative_and_subnormal")


@cocotb.test()
@watched(790)
async def all_zero_ensemble(dut):
    bench = await start(dut, 6)
    zeros = np.zeros((16, 16), dtype=np.int64)
    cases = [(Adapt(doppler=True, lo_max=9, doppler_threshold=1), (9, 16)),
             (Adapt(depth=True, lo_max=9), (2, 16)),
             (Adapt(depth=True, lo_max=9, clutter_depth=1), (9, 16)),
             (Adapt(floor=True, lo_max=9), (2, 3)),
             (full_adapt(9), (9, 10))]
    for adapt, expected in cases:
        case = bits_case([0] * 16, zeros, zeros, 2, 16, adapt, f"all zero, {expected}")
        outcome = await run_and_check(bench, case)
        if (outcome.lo, outcome.hi) != expected:
            bench.errors.append(f"{case.name}: lo, hi {outcome.lo}, {outcome.hi}")
    bench.finish("all_zero_ensemble")


@cocotb.test()
@watched(430)
async def rank_one_above_rank(dut):
    bench = await start(dut, 7)
    rng = bench.rng
    frames = 16
    time = np.arange(frames)
    clutter = np.exp(2j * np.pi * 0.004 * time) / 4.0
    basis = random_vectors(rng, frames)
    basis[:, 0] = clutter
    vectors, _ = np.linalg.qr(basis)
    values = np.concatenate([[3.0e9], np.zeros(frames - 1)])
    for adapt in (full_adapt(8), Adapt(doppler=True, lo_max=8, doppler_threshold=500), Adapt(depth=True, lo_max=8)):
        case = vectors_case(values, vectors, 3, 16, adapt, "rank one, LO = 3")
        await run_and_check(bench, case)
    bench.finish("rank_one_above_rank")


@cocotb.test()
@watched(570)
async def alternating_column(dut):
    bench = await start(dut, 8)
    rng = bench.rng
    frames = 16
    v_re, v_im = cutoff.vector_16(random_vectors(rng, frames))
    alternating = np.array([8192 if t % 2 == 0 else -8192 for t in range(frames)])
    for rank in (2, 3):
        re, im = v_re.copy(), v_im.copy()
        re[:, rank] = alternating
        im[:, rank] = 0
        # every other candidate rank is given a phase near zero so that only the alternating one passes
        for other in range(1, 7):
            if other != rank:
                re[:, other] = 9000
                im[:, other] = 0
        for threshold in (32767, 32768):
            adapt = Adapt(doppler=True, lo_max=6, doppler_threshold=threshold)
            bits = cutoff.fp32_bits(np.linspace(100.0, 1.0, frames)).tolist()
            case = bits_case(bits, re, im, 1, 12, adapt, f"alternating rank {rank}, threshold {threshold}")
            outcome = await run_and_check(bench, case)
            if outcome.lo != rank:
                bench.errors.append(f"{case.name}: lo {outcome.lo}, expected {rank}")
    bench.finish("alternating_column")


@cocotb.test()
@watched(4_160)
async def each_test_alone_and_together(dut):
    bench = await start(dut, 9)
    rng = bench.rng
    for frames in (16, 32):
        for enables in range(1, 8):
            adapt = full_adapt(frames // 2, clutter_depth=96, threshold=3000, noise_margin=40)
            adapt.depth, adapt.doppler, adapt.floor = bool(enables & 1), bool(enables & 2), bool(enables & 4)
            case = scene_case(np.random.default_rng([9, frames]), frames, 0, frames, adapt,
                              f"N = {frames}, enables {enables}", clutter_rank=2, blood_rank=4, blood_db=30.0)
            await run_and_check(bench, case)
    bench.finish("each_test_alone_and_together")


@cocotb.test()
@watched(3_070)
async def floor_below_resolution(dut):
    # a curve whose smallest eigenvalues scatter around zero: the floor comes from lambda_0 - FLOOR_DEPTH
    bench = await start(dut, 19)
    rng = np.random.default_rng(19)
    frames = 200
    values = np.concatenate([[1.4e6, 7.0e5, 3.0e5], 2.0 * 10 ** rng.uniform(-0.05, 0.05, 20),
                             0.02 + rng.uniform(-0.25, 0.25, frames - 23)])
    values = np.sort(values)[::-1]
    vectors = random_vectors(rng, frames)
    for floor_depth, expected_hi in ((320, 23), (200, None)):
        adapt = Adapt(depth=True, floor=True, lo_max=10, clutter_depth=160, floor_depth=floor_depth, noise_margin=4)
        case = vectors_case(values, vectors, 1, 100, adapt, f"floor depth {floor_depth}")
        outcome = await run_and_check(bench, case)
        if expected_hi is not None and (outcome.lo, outcome.hi) != (3, expected_hi):
            bench.errors.append(f"{case.name}: lo, hi {outcome.lo}, {outcome.hi}, expected 3, {expected_hi}")
    bench.finish("floor_below_resolution")


@cocotb.test()
@watched(10_800)
async def random_cases(dut):
    bench = await start(dut, 11, v_latency=0, eig_latency=0)
    for index in range(60):
        case = random_case(bench.rng, f"random {index}")
        await run_and_check(bench, case, ready_probability=float(bench.rng.choice([1.0, 0.6, 0.2])))
    bench.finish("random_cases")


@cocotb.test()
@watched(8_280)
async def random_cases_slow_memory(dut):
    bench = await start(dut, 12, v_latency=6, eig_latency=5)
    for index in range(30):
        case = random_case(bench.rng, f"random slow {index}")
        await run_and_check(bench, case, ready_probability=float(bench.rng.choice([1.0, 0.5])))
    bench.finish("random_cases_slow_memory")


@cocotb.test()
@watched(3_310)
async def cancel_in_pass_and_scan(dut):
    bench = await start(dut, 13)
    rng = bench.rng
    for phase, points in (("pass", (0, 1, 5, 40, 95)), ("scan", (0, 1, 7, 15))):
        for point in points:
            case = scene_case(rng, 16, 1, 16, full_adapt(12), f"cancel in the {phase} at {point}")
            outcome = await bench.run(case, cancel_in=phase, cancel_at=point)
            if outcome.aborted != phase:
                bench.errors.append(f"{case.name}: the job ended before the cancel")
            cover_case(case, case.lo_bound, case.hi_bound, phase)
            clean = scene_case(rng, 24, 2, 20, full_adapt(11), f"clean job after the cancel in the {phase}")
            await run_and_check(bench, clean)
    bench.finish("cancel_in_pass_and_scan")


@cocotb.test()
@watched(12_300)
async def record_backpressure(dut):
    bench = await start(dut, 14)
    rng = bench.rng
    for frames, probability in ((24, 0.3), (25, 0.3), (256, 0.4), (256, 0.05), (40, 0.0001 + 0.5)):
        adapt = full_adapt(min(frames - 1, 30))
        case = scene_case(rng, frames, 0, frames, adapt, f"backpressure N = {frames}", clutter_rank=2)
        await run_and_check(bench, case, ready_probability=probability, record_gap=int(rng.integers(0, 30)))
    bench.finish("record_backpressure")


async def phase_cycles(dut, label, limit, seed):
    bench = await start(dut, seed)
    rng = bench.rng
    shapes = ((200, 0, 50, 200), (200, 10, 10, 200), (200, 0, 50, 100), (32, 0, 31, 32), (8, 1, 1, 8), (2, 0, 1, 2),
              (256, 0, 255, 256), (17, 4, 9, 12))
    for frames, lo, lo_max, hi in shapes:
        case = scene_case(rng, frames, lo, hi, full_adapt(lo_max), f"cycles N = {frames}, LO {lo}, LO_MAX {lo_max}, "
                          f"HI {hi}", clutter_rank=1)
        outcome = await run_and_check(bench, case)
        dut._log.info(f"{case.name}: pass {outcome.pass_cycles} cycles, scan {outcome.scan_cycles} cycles")
    values = bench.latencies.get(label, set())
    dut._log.info(f"{label} cycles beyond the specification's count and the memory's latency: {sorted(values)}")
    if values != {limit}:
        bench.errors.append(f"{label} latency {sorted(values)}, expected {limit}")
    marks = bench.latencies.get("marks", set())
    dut._log.info(f"first V request and floor reads after start, first scan request after pass_done: {marks}")
    if marks != {((1, 1, 2), 1)}:
        bench.errors.append(f"request cycles {sorted(marks)}, expected V and lambda_0 at 1, lambda_(N-1) at 2 "
                            f"and the scan from pass_done + 1")
    bench.finish(f"{label}_cycles")


@cocotb.test()
@watched(46_600)
async def pass_cycles(dut):
    await phase_cycles(dut, "pass", PASS_LATENCY, 15)


@cocotb.test()
@watched(46_600)
async def scan_cycles(dut):
    await phase_cycles(dut, "scan", SCAN_LATENCY, 16)
