import math
import struct
import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

from ysr_model import cutoff, memory  # noqa: E402
from ysr_model.cutoff import Adapt  # noqa: E402


def bits_of(value):
    return struct.unpack("<I", struct.pack("<f", value))[0]


def scalar_code(value):
    # 16 (e + m) truncated, from frexp rather than from the bits
    if not value > 0.0 or value < 2.0 ** -126:
        return 0
    fraction, exponent = math.frexp(value)
    biased = exponent - 1 + 127
    return 16 * biased + int(math.floor(16.0 * (2.0 * fraction - 1.0)))


def scalar_lag_one(column):
    re = im = 0
    for t in range(len(column) - 1):
        a, b = column[t + 1]
        c, d = column[t]
        re += a * c + b * d
        im += b * c - a * d
    return re, im


def curve_bits(values):
    return [bits_of(value) for value in values]


# log2 code

def test_code_hand_cases():
    cases = {1.0: 16 * 127, 2.0: 16 * 128, 1.5: 16 * 127 + 8, 1.9999: 16 * 127 + 15, 0.5: 16 * 126,
             2.0 ** -126: 16, 3.0e38: 16 * 254 + 12}
    for value, code in cases.items():
        assert cutoff.log2_code(bits_of(value)) == code, value
    for bits in (0x00000000, 0x80000000, 0x00000001, 0x007FFFFF, 0xBF800000, 0x80800000):
        assert cutoff.log2_code(bits) == 0, hex(bits)


def test_code_against_frexp():
    rng = np.random.default_rng(3)
    values = np.float32(10.0) ** rng.uniform(-37, 38, 5000).astype(np.float32)
    values = values.astype(np.float32)
    codes = cutoff.log2_code(values.view(np.uint32))
    for value, code in zip(values, codes):
        assert code == scalar_code(float(value)), float(value)
    # Mitchell's approximation loses at most 0.086 octave, and truncation one more code
    exact = 16.0 * (np.log2(values.astype(np.float64)) + 127.0)
    assert np.all(codes <= exact + 1e-9)
    assert np.all(codes > exact - 16 * 0.0861 - 1)


def test_fp32_bits_round():
    assert cutoff.fp32_bits([1.0, -2.0, 0.0]).tolist() == [0x3F800000, 0xC0000000, 0]


# Doppler content

def test_lag_one_against_scalar():
    rng = np.random.default_rng(5)
    for frames in (2, 3, 8, 33, 256):
        v_re = rng.integers(-32767, 32768, size=(frames, 3))
        v_im = rng.integers(-32767, 32768, size=(frames, 3))
        r_re, r_im = cutoff.lag_one_column(v_re, v_im)
        for column in range(3):
            expected = scalar_lag_one(list(zip(v_re[:, column].tolist(), v_im[:, column].tolist())))
            assert (int(r_re[column]), int(r_im[column])) == expected


def test_phase_of_alternating_column_is_minus_pi():
    frames = 16
    v_re = np.array([[23170 if t % 2 == 0 else -23170] for t in range(frames)])
    v_im = np.zeros_like(v_re)
    r_re, r_im = cutoff.lag_one_column(v_re, v_im)
    assert r_im[0] == 0 and r_re[0] < 0
    phase = int(cutoff.ideal_phase(r_re, r_im)[0])
    assert phase == -32768
    assert cutoff.phase_magnitude(phase) == 32768
    for threshold in (32767, 32768):
        adapt = Adapt(doppler=True, lo_max=1, doppler_threshold=threshold)
        assert cutoff.decide([bits_of(1.0)] * 2, [-32768, 0], 2, 0, 2, adapt) == (0, 2)


def test_phase_of_tones():
    frames = 32
    time = np.arange(frames)
    for step in (0.0, 0.003, 0.1, -0.25, 0.4999, -0.4):
        column = np.exp(2j * np.pi * step * time) / np.sqrt(frames)
        v_re, v_im = cutoff.vector_16(column[:, None])
        phase = int(cutoff.ideal_phase(*cutoff.lag_one_column(v_re, v_im))[0])
        expected = step * 65536.0
        assert cutoff.phase_distance(phase, int(round(expected))) <= 1, step


def test_zero_column_phase_zero():
    v = np.zeros((8, 1), dtype=np.int64)
    assert int(cutoff.ideal_phase(*cutoff.lag_one_column(v, v))[0]) == 0


def test_unit_factor_cancels():
    rng = np.random.default_rng(8)
    column = rng.standard_normal(24) + 1j * rng.standard_normal(24)
    column /= np.linalg.norm(column)
    base = cutoff.float64_phases(column[:, None] * np.ones((1, 24)), 0, 0)[0]
    for angle in np.linspace(-3.0, 3.0, 7):
        turned = cutoff.float64_phases(column[:, None] * np.exp(1j * angle) * np.ones((1, 24)), 0, 0)[0]
        assert abs(turned - base) < 1e-6
        v_re, v_im = cutoff.vector_16(column[:, None] * np.exp(1j * angle))
        phase = int(cutoff.ideal_phase(*cutoff.lag_one_column(v_re, v_im))[0])
        assert cutoff.phase_distance(phase, int(round(base))) <= 2


def test_vector_conversion_rounds_and_saturates():
    values = np.array([[0.5 + 1j], [-1.0 - 0.25j], [2.0 ** -16 + 1e-40j], [3.0 * 2.0 ** -16 - 2.0 ** -16 * 1j]])
    v_re, v_im = cutoff.vector_16(values)
    assert v_re[:, 0].tolist() == [16384, -32767, 0, 2]
    assert v_im[:, 0].tolist() == [32767, -8192, 0, 0]


def test_candidate_phases_only_in_window():
    rng = np.random.default_rng(2)
    v_re = rng.integers(-20000, 20000, size=(10, 10))
    v_im = rng.integers(-20000, 20000, size=(10, 10))
    phases = cutoff.candidate_phases(v_re, v_im, 10, 3, 6)
    assert np.all(phases[:3] == 0) and np.all(phases[7:] == 0)
    for rank in range(3, 7):
        assert phases[rank] == cutoff.ideal_phase(*cutoff.lag_one_column(v_re[:, [rank]], v_im[:, [rank]]))[0]


def test_pass_requests_and_cycles():
    requests = cutoff.pass_requests(5, 1, 4)
    assert requests[:5] == [(1, 2, t) for t in range(5)]
    assert requests[5:] == [(3, 4, t) for t in range(5)]
    assert cutoff.pass_requests(4, 3, 3) == [(3, None, t) for t in range(4)]
    assert cutoff.pass_requests(6, 2, 4)[-1] == (4, 5, 5)
    assert cutoff.pass_cycles(200, 0, 50) == 26 * 200
    assert cutoff.pass_cycles(8, 1, 1) == 8
    assert cutoff.scan_cycles(200) == 200


# decision

def test_decision_tests_off():
    curve = curve_bits([100.0, 10.0, 1.0, 0.1])
    assert cutoff.decide(curve, [0] * 4, 4, 1, 3, Adapt(lo_max=2)) == (1, 3)


def test_depth_decision():
    # codes 2032 + 16 log2 of each value
    curve = curve_bits([2.0 ** 20, 2.0 ** 18, 2.0 ** 12, 2.0 ** 11, 2.0 ** 2, 1.0])
    adapt = Adapt(depth=True, lo_max=4, clutter_depth=16 * 8)
    assert cutoff.decide(curve, [0] * 6, 6, 0, 6, adapt) == (2, 6)
    adapt.clutter_depth = 16 * 8 + 1
    assert cutoff.decide(curve, [0] * 6, 6, 0, 6, adapt) == (3, 6)
    adapt.clutter_depth = 0
    assert cutoff.decide(curve, [0] * 6, 6, 1, 6, adapt) == (1, 6)
    adapt.clutter_depth = 4095
    assert cutoff.decide(curve, [0] * 6, 6, 1, 6, adapt) == (4, 6)


def test_doppler_and_both():
    curve = curve_bits([2.0 ** 20, 2.0 ** 19, 2.0 ** 10, 2.0 ** 9, 2.0 ** 8, 1.0])
    phases = [0, 9000, 100, 12000, -15000, 0]
    both = Adapt(depth=True, doppler=True, lo_max=4, clutter_depth=100, doppler_threshold=5000)
    assert cutoff.decide(curve, phases, 6, 0, 6, Adapt(doppler=True, lo_max=4, doppler_threshold=5000)) == (1, 6)
    assert cutoff.decide(curve, phases, 6, 0, 6, Adapt(depth=True, lo_max=4, clutter_depth=100)) == (2, 6)
    assert cutoff.decide(curve, phases, 6, 0, 6, both) == (3, 6)
    both.doppler_threshold = 15001
    assert cutoff.decide(curve, phases, 6, 0, 6, both) == (4, 6)
    assert cutoff.decide(curve, [0] * 6, 6, 0, 6, both) == (4, 6)


def test_all_zero_ensemble():
    curve = [0] * 8
    assert cutoff.decide(curve, [0] * 8, 8, 1, 8, Adapt(doppler=True, lo_max=5, doppler_threshold=1)) == (5, 8)
    assert cutoff.decide(curve, [0] * 8, 8, 1, 8, Adapt(depth=True, lo_max=5)) == (1, 8)
    assert cutoff.decide(curve, [0] * 8, 8, 1, 8, Adapt(floor=True, lo_max=5)) == (1, 2)


def test_lo_max_bounds():
    curve = curve_bits([8.0, 4.0, 2.0])
    adapt = Adapt(depth=True, lo_max=2, clutter_depth=4095)
    assert cutoff.decide(curve, [0] * 3, 3, 2, 3, adapt) == (2, 3)
    assert cutoff.decide(curve, [0] * 2, 2, 0, 2, Adapt(depth=True, lo_max=1, clutter_depth=17)) == (1, 2)


def test_floor_decision():
    values = [2.0 ** 20, 2.0 ** 12, 2.0 ** 10, 2.0 ** 3, 2.0 ** 2.5, 2.0 ** 2]
    curve = curve_bits(values)
    adapt = Adapt(floor=True, lo_max=1, floor_depth=320, noise_margin=16)
    # floor at 2^2, margin of an octave: rank 3 (2^3) passes
    assert cutoff.decide(curve, [0] * 6, 6, 1, 6, adapt) == (1, 3)
    adapt.noise_margin = 15
    assert cutoff.decide(curve, [0] * 6, 6, 1, 6, adapt) == (1, 4)
    adapt.noise_margin = 0
    assert cutoff.decide(curve, [0] * 6, 6, 1, 5, adapt) == (1, 5)
    # the resolution term decides when it lies above the smallest eigenvalue
    adapt = Adapt(floor=True, lo_max=1, floor_depth=16 * 10, noise_margin=0)
    assert cutoff.decide(curve, [0] * 6, 6, 1, 6, adapt) == (1, 2)


def test_floor_term_signed():
    # lambda_0 below 2^-117 has a code under 160, so code(lambda_0) - FLOOR_DEPTH is negative and loses
    values = [2.0 ** -120, 2.0 ** -123, 2.0 ** -125]
    codes = cutoff.log2_code(curve_bits(values))
    assert codes[0] < 160
    adapt = Adapt(floor=True, lo_max=0, floor_depth=320)
    assert cutoff.floor_code(codes, adapt) == codes[-1]
    assert cutoff.decide(curve_bits(values), [0] * 3, 3, 0, 3, adapt) == (0, 2)


def test_floor_with_negative_smallest_eigenvalue():
    # N = 200, rank-3 clutter near 1.4e6, blood near 2.0 over 20 ranks, noise near 0.02 below the solver's
    # resolution so that it scatters around zero
    rng = np.random.default_rng(19)
    values = np.concatenate([[1.4e6, 7.0e5, 3.0e5], 2.0 * 10 ** rng.uniform(-0.05, 0.05, 20),
                             0.02 + rng.uniform(-0.25, 0.25, 177)])
    values = np.sort(values)[::-1]
    assert values[-1] < 0
    curve = cutoff.fp32_bits(values)
    adapt = Adapt(depth=True, floor=True, lo_max=10, clutter_depth=160, floor_depth=320, noise_margin=4)
    assert cutoff.decide(curve, [0] * 200, 200, 1, 100, adapt) == (3, 23)
    # without the resolution term the floor is the smallest code and hi falls to HI
    adapt.floor_depth = 4095
    assert cutoff.decide(curve, [0] * 200, 200, 1, 100, adapt) == (3, 100)


def test_ties_and_candidates():
    curve = curve_bits([4.0, 4.0, 4.0, 1.0])
    adapt = Adapt(depth=True, lo_max=2, clutter_depth=1)
    assert cutoff.decide(curve, [0] * 4, 4, 0, 4, adapt) == (2, 4)
    adapt = Adapt(doppler=True, lo_max=3, doppler_threshold=1000)
    outcomes = cutoff.decide_candidates(curve, [0, 999, 1001, 5000], 4, 0, 4, adapt)
    assert outcomes == {(1, 4), (2, 4), (3, 4)}
    assert cutoff.decide_candidates(curve, [0, 10, 1500, 0], 4, 0, 4, adapt) == {(2, 4)}


def test_refusals():
    assert cutoff.refused(8, 2, 2, Adapt())
    assert cutoff.refused(8, 1, 9, Adapt())
    assert not cutoff.refused(8, 1, 8, Adapt())
    assert not cutoff.refused(8, 1, 8, Adapt(lo_max=0))
    assert cutoff.refused(8, 1, 8, Adapt(depth=True, lo_max=0))
    assert cutoff.refused(8, 1, 8, Adapt(doppler=True, lo_max=8))
    assert not cutoff.refused(8, 1, 8, Adapt(doppler=True, lo_max=7))
    assert not cutoff.refused(8, 1, 8, Adapt(floor=True, lo_max=1, floor_depth=320))
    assert cutoff.refused(8, 1, 8, Adapt(floor=True, lo_max=1, floor_depth=321))
    assert not cutoff.refused(8, 1, 8, Adapt(depth=True, lo_max=1, floor_depth=321))


def test_register_packing():
    adapt = Adapt(depth=True, floor=True, lo_max=0x1AB, clutter_depth=0x123, floor_depth=0x140, noise_margin=0xABC,
                  doppler_threshold=0x8000)
    assert adapt.registers() == (0x01AB0005, 0x01400123, 0x80000ABC)
    packed = adapt.packed()
    assert packed >> 63 == 1 and (packed >> 62) & 1 == 0 and (packed >> 61) & 1 == 1
    assert (packed >> 52) & 0x1FF == 0x1AB and (packed >> 40) & 0xFFF == 0x123
    assert (packed >> 28) & 0xFFF == 0x140 and (packed >> 16) & 0xFFF == 0xABC and packed & 0xFFFF == 0x8000
    assert cutoff.chosen_register(3, 17) == 0x00110003


# record

def test_record_sizes():
    assert cutoff.record_bytes(2) == 256
    assert cutoff.record_bytes(24) == 256
    assert cutoff.record_bytes(25) == 512
    assert cutoff.record_bytes(256) == 2304
    assert cutoff.record_beats(256) == 36
    assert cutoff.record_offset(256, False) == 1024
    assert cutoff.record_offset(256, True) == 1024 + 512
    assert cutoff.record_offset(100, True) == 512 + 256


def test_record_layout():
    eig = [0x4B000000, 0xBF800000]
    data = cutoff.build_record(1, 2, 2, eig, [-32768, 1234])
    assert len(data) == 256
    words = struct.unpack("<64I", data)
    assert words[:3] == (1, 2, 2) and not any(words[3:16])
    assert words[16:20] == (0x4B000000, 0xFFFF8000, 0xBF800000, 1234)
    assert not any(words[20:])
    beats = cutoff.record_to_beats(data)
    assert len(beats) == 4 and beats[0] & 0xFFFFFFFF == 1 and (beats[1] >> 32) & 0xFFFFFFFF == 0xFFFF8000
    assert cutoff.beats_to_record(beats) == data


def test_record_round_trip_and_faults():
    rng = np.random.default_rng(11)
    for frames in (2, 8, 24, 25, 200, 256):
        eig = rng.integers(0, 1 << 32, size=frames).tolist()
        phases = rng.integers(-32768, 32768, size=frames).tolist()
        data = cutoff.build_record(0, frames, frames, eig, phases)
        record = cutoff.parse_record(data)
        assert (record.lo, record.hi, record.frames) == (0, frames, frames)
        assert record.eig_bits == eig and record.phases == phases and not record.problems
    data = bytearray(cutoff.build_record(0, 2, 2, [0, 0], [5, -5]))
    data[200] = 1
    assert cutoff.parse_record(bytes(data)).problems
    data = bytearray(cutoff.build_record(0, 2, 2, [0, 0], [5, -5]))
    data[70] = 1
    assert cutoff.parse_record(bytes(data)).problems
    data = bytearray(cutoff.build_record(0, 2, 2, [0, 0], [5, -5]))
    data[20] = 1
    assert cutoff.parse_record(bytes(data)).problems


def test_check_record():
    curve = curve_bits([2.0 ** 20, 2.0 ** 19, 2.0 ** 10, 1.0])
    adapt = Adapt(depth=True, doppler=True, lo_max=2, clutter_depth=100, doppler_threshold=500)
    phases = [0, 800, -900, 0]
    good = cutoff.parse_record(cutoff.build_record(2, 4, 4, curve, phases))
    assert cutoff.check_record(good, 0, 4, adapt) == []
    wrong = cutoff.parse_record(cutoff.build_record(1, 4, 4, curve, phases))
    assert cutoff.check_record(wrong, 0, 4, adapt)
    stray = cutoff.parse_record(cutoff.build_record(2, 4, 4, curve, [0, 800, -900, 7]))
    assert cutoff.check_record(stray, 0, 4, adapt)


def test_buffer_outcomes():
    pixels, frames = 256, 8
    power = memory.frame_bytes(pixels)
    velocity = memory.velocity_bytes(pixels)
    record = cutoff.record_bytes(frames)
    outcome = cutoff.image_outcome(power + record + 512, pixels, False, frames)
    assert outcome["record"] and outcome["status"] == 512 | memory.STATUS_COMPLETE
    outcome = cutoff.image_outcome(power + record - 256, pixels, False, frames)
    assert outcome["record_skipped"] and outcome["kind"] == "power"
    assert outcome["status"] == (record - 256) | memory.STATUS_COMPLETE | cutoff.STATUS_RECORD_SKIPPED
    outcome = cutoff.image_outcome(power + velocity + record, pixels, True, frames)
    assert outcome["record"] and outcome["status"] == memory.STATUS_COMPLETE
    outcome = cutoff.image_outcome(power + velocity, pixels, True, frames)
    assert outcome["kind"] == "both" and outcome["record_skipped"]
    assert outcome["status"] == memory.STATUS_COMPLETE | cutoff.STATUS_RECORD_SKIPPED
    outcome = cutoff.image_outcome(power + velocity - 256, pixels, True, frames)
    assert outcome["kind"] == "power" and outcome["skipped"] and outcome["record_skipped"]
    assert outcome["status"] == ((velocity - 256) | memory.STATUS_COMPLETE | memory.STATUS_VELOCITY_SKIPPED
                                 | cutoff.STATUS_RECORD_SKIPPED)
    outcome = cutoff.image_outcome(power - 256, pixels, True, frames)
    assert outcome["kind"] == "dropped" and not outcome["record_skipped"] and outcome["status"] == power - 256


# float64 chain

def scene_adapt(prediction_codes, clutter_rank, lo_max, threshold=3000):
    # depth halfway between the last clutter rank and the first blood rank of the known scene
    gap = (int(prediction_codes[0] - prediction_codes[clutter_rank - 1])
           + int(prediction_codes[0] - prediction_codes[clutter_rank])) // 2
    return Adapt(depth=True, doppler=True, lo_max=lo_max, clutter_depth=gap, doppler_threshold=threshold)


@pytest.mark.parametrize("clutter_rank", [1, 2, 3])
@pytest.mark.parametrize("frames", [8, 16, 32])
def test_lo_predicted_at_50db(clutter_rank, frames):
    rng = np.random.default_rng([50, clutter_rank, frames])
    ensemble = cutoff.scene(256, frames, rng, clutter_rank=clutter_rank, blood_db=50.0, blood_rank=3)
    values, _ = cutoff.float64_curve(ensemble)
    adapt = scene_adapt(cutoff.log2_code(cutoff.fp32_bits(values)), clutter_rank, lo_max=frames // 2)
    for enables in ((True, False), (False, True), (True, True)):
        adapt.depth, adapt.doppler = enables
        prediction = cutoff.predict(ensemble, 0, frames, adapt)
        assert prediction.lo == clutter_rank, enables
        if adapt.depth:
            assert prediction.depth_margin >= 16
        if adapt.doppler:
            assert prediction.doppler_margin >= 500


@pytest.mark.parametrize("frames", [16, 32])
def test_hi_predicted_at_30db(frames):
    clutter_rank, blood_rank = 2, 4
    rng = np.random.default_rng([30, frames])
    ensemble = cutoff.scene(256, frames, rng, clutter_rank=clutter_rank, blood_db=30.0, blood_rank=blood_rank,
                            noise_db=10.0)
    values, _ = cutoff.float64_curve(ensemble)
    assert values[-1] > 2.0 ** -20 * values[0]
    adapt = scene_adapt(cutoff.log2_code(cutoff.fp32_bits(values)), clutter_rank, lo_max=frames // 2)
    adapt.floor = True
    adapt.floor_depth = 320
    adapt.noise_margin = 40
    prediction = cutoff.predict(ensemble, 0, frames, adapt)
    assert (prediction.lo, prediction.hi) == (clutter_rank, clutter_rank + blood_rank)
    assert prediction.floor_margin >= 8


def test_noise_below_resolution_at_50db():
    # the noise ranks of the 50 dB scene lie below 2^-20 of lambda_0, so only the resolution term can place the floor
    rng = np.random.default_rng(77)
    ensemble = cutoff.scene(256, 32, rng, clutter_rank=2, blood_db=50.0, blood_rank=4, noise_db=10.0)
    values, _ = cutoff.float64_curve(ensemble)
    assert values[6] < 2.0 ** -20 * values[0]
    scattered = cutoff.solver_scatter(values, rng)
    adapt = Adapt(depth=True, floor=True, lo_max=16, clutter_depth=200, floor_depth=320, noise_margin=0)
    lo, hi = cutoff.decide(cutoff.fp32_bits(scattered), [0] * 32, 32, 0, 32, adapt)
    assert lo == 2 and 2 < hi <= 32


def test_quantized_phases_near_float64():
    rng = np.random.default_rng(4)
    ensemble = cutoff.scene(256, 16, rng, clutter_rank=2, blood_db=50.0, blood_rank=4)
    _, vectors = cutoff.float64_curve(ensemble)
    v_re, v_im = cutoff.vector_16(vectors)
    exact = cutoff.candidate_phases(v_re, v_im, 16, 0, 8)
    reference = cutoff.float64_phases(vectors, 0, 8)
    for rank in range(9):
        assert cutoff.phase_distance(exact[rank], int(np.floor(reference[rank] + 0.5))) <= 2, rank


def test_phase_bounds():
    rng = np.random.default_rng(6)
    ensemble = cutoff.scene(256, 16, rng, clutter_rank=2, blood_db=30.0, blood_rank=3)
    values, vectors = cutoff.float64_curve(ensemble)
    bounds = cutoff.phase_bounds(values, vectors, 0, 4, sweeps=6, offdiag=0.0)
    # the clutter ranks are 6 dB apart and have a bound, the weaker blood ranks 2 dB apart have none
    assert 2 < bounds[0] < bounds[1] < 100
    assert bounds[3] is None
    # equal eigenvalues have no bound
    tied = cutoff.phase_bounds(np.array([4.0, 2.0, 2.0, 1.0]), np.eye(4, dtype=complex), 0, 3, 1, 0.0)
    assert tied[1] is None and tied[2] is None
    # an off-diagonal remainder as large as the gap leaves no bound
    assert cutoff.phase_bounds(values, vectors, 0, 0, 6, offdiag=values[0])[0] is None
