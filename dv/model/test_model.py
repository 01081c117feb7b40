import functools
import math
import sys
import time
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

from ysr_model import acq, ingress, memory, svd  # noqa: E402


def small_config(**changes):
    cfg = acq.AcqConfig(channels=32, samples=128, cols=16, rows=16, grid_x0=-120, grid_z0=200, grid_dx=15,
                        grid_dz=13, elem_x0=-250, elem_pitch=16, fnum=40, demod_step=3000, sum_shift=1,
                        out_shift=2,
                        angles=[acq.AngleEntry(0, 0, 0), acq.AngleEntry(1500, -37, 5), acq.AngleEntry(-1500, 37, -5)],
                        window=[65535 - 900 * k for k in range(64)])
    for name, value in changes.items():
        setattr(cfg, name, value)
    return cfg


def scalar_lane(cfg, entry, column, row, lane):
    x = cfg.grid_x0 + column * cfg.grid_dx
    z = cfg.grid_z0 + row * cfg.grid_dz
    xe = cfg.elem_x0 + lane * cfg.elem_pitch
    receive = (math.isqrt(4 * ((x - xe) ** 2 + z * z)) + 1) // 2
    transmit = entry.origin + column * entry.dcol + row * entry.drow
    delay = receive + (transmit >> 4)
    sample, frac = delay >> 4, delay & 15
    valid = lane < cfg.channels and delay >= 0 and sample + 1 <= cfg.samples - 1
    gain = (cfg.fnum << 20) // z
    index = (abs(x - xe) * gain) >> 18
    weight = cfg.window[index] if index < 64 and valid else 0
    phase = ((delay * cfg.demod_step) % 65536) >> 6
    return dict(receive=receive, delay=delay, sample=sample, frac=frac, valid=valid, index=index, weight=weight,
                phase=phase)


def scalar_pixel(rf, cfg, entry, column, row):
    total_re = total_im = 0
    for lane in range(cfg.channels):
        control = scalar_lane(cfg, entry, column, row, lane)
        if not control["valid"]:
            continue
        n, f = control["sample"], control["frac"]
        vi = int(rf[lane, n, 0]) * (16 - f) + int(rf[lane, n + 1, 0]) * f
        vq = int(rf[lane, n, 1]) * (16 - f) + int(rf[lane, n + 1, 1]) * f
        angle = 2 * math.pi * control["phase"] / 1024
        sin = round(32767 * math.sin(angle))
        cos = round(32767 * math.sin(2 * math.pi * ((control["phase"] + 256) % 1024) / 1024))
        wc = (control["weight"] * cos) >> 16
        ws = (control["weight"] * sin) >> 16
        total_re += (vi * wc - vq * ws) >> 15
        total_im += (vi * ws + vq * wc) >> 15
    return total_re, total_im


# tables and walk

def test_sine_table():
    assert acq.SIN[0] == 0 and acq.SIN[256] == 32767 and acq.SIN[768] == -32767
    assert acq.COS[0] == 32767 and acq.COS[256] == 0
    assert np.all(acq.COS == acq.SIN[(np.arange(1024) + 256) % 1024])
    assert np.max(np.abs(acq.SIN - 32767 * np.sin(2 * np.pi * np.arange(1024) / 1024))) <= 0.5


def test_walk_order():
    cfg = small_config(cols=24, rows=5)
    column, row = acq.walk_order(cfg)
    expected = [(8 * g + k, j) for g in range(3) for j in range(5) for k in range(8)]
    assert list(zip(column.tolist(), row.tolist())) == expected
    assert np.array_equal(acq.walk_position(cfg, column, row), np.arange(cfg.pixels))


def test_config_checks():
    assert acq.config_errors(small_config()) == []
    assert acq.config_errors(small_config(cols=12))
    assert acq.config_errors(small_config(cols=8, rows=7))
    assert acq.config_errors(small_config(grid_dx=32))
    assert acq.config_errors(small_config(channels=24))


# geometry against scalar code

def test_lane_controls_match_scalar():
    cfg = small_config()
    for entry in cfg.angles:
        control = acq.lane_controls(cfg, entry)
        column, row = acq.walk_order(cfg)
        for position in range(0, cfg.pixels, 7):
            for lane in range(0, acq.LANES, 5):
                expected = scalar_lane(cfg, entry, int(column[position]), int(row[position]), lane)
                for name, value in expected.items():
                    assert control[name][position, lane] == value, (name, position, lane)


def test_receive_distance_against_float():
    cfg = small_config(grid_x0=-30000, grid_z0=16, grid_dx=31, grid_dz=31, cols=64, rows=16, elem_pitch=255,
                       elem_x0=-20000)
    receive = acq.receive_distance(cfg)
    x, z = acq.pixel_positions(cfg)
    exact = np.hypot(x[:, None] - acq.element_positions(cfg)[None, :], z[:, None])
    assert np.all(np.abs(receive - exact) <= 0.5 + 1e-9)
    ties = np.abs(np.abs(receive - exact) - 0.5) < 1e-9
    assert np.all(receive[ties] > exact[ties])


def test_reciprocal_and_index_against_float():
    cfg = small_config(fnum=255, grid_z0=16, rows=64, cols=8, grid_dz=31)
    control = acq.lane_controls(cfg, cfg.angles[0])
    _, z = acq.pixel_positions(cfg)
    assert np.all(control["gain"] == np.floor((1 << 20) * 255 / z))


def test_invalid_lanes_are_zero():
    cfg = small_config(samples=20)
    control = acq.lane_controls(cfg, cfg.angles[0])
    assert np.all(control["weight"][~control["valid"]] == 0)
    assert not control["valid"][:, cfg.channels:].any()
    assert (~control["valid"][:, :cfg.channels]).any()


def test_beamform_matches_scalar():
    cfg = small_config()
    rng = np.random.default_rng(7)
    for entry in cfg.angles:
        rf = acq.random_rf(cfg, rng, 30000)
        tree = acq.beamform_firing(rf, cfg, entry)
        column, row = acq.walk_order(cfg)
        for position in range(0, cfg.pixels, 11):
            expected = scalar_pixel(rf, cfg, entry, int(column[position]), int(row[position]))
            assert tuple(tree[position]) == expected


def test_delays_beyond_samples_contribute_nothing():
    cfg = small_config(samples=16)
    rng = np.random.default_rng(3)
    rf = acq.random_rf(cfg, rng)
    tree = acq.beamform_firing(rf, cfg, cfg.angles[0])
    control = acq.lane_controls(cfg, cfg.angles[0], cfg.channels)
    silent = ~control["valid"].any(axis=1)
    assert silent.any()
    assert np.all(tree[silent] == 0)


def test_compound_saturation():
    cfg = small_config(sum_shift=0, out_shift=0)
    big = np.full((cfg.pixels, 2), (1 << 23) - 10, dtype=np.int64)
    assert np.all(acq.compound_group([big, big], cfg) == 32767)
    assert np.all(acq.compound_group([big, big, -big], cfg) == 9)
    cfg.out_shift = 8
    assert np.all(acq.compound_group([big, big], cfg) == ((1 << 23) - 1) >> 8)
    small = np.full((cfg.pixels, 2), -5, dtype=np.int64)
    cfg.sum_shift, cfg.out_shift = 1, 0
    assert np.all(acq.compound_group([small], cfg) == -3)


def test_point_target_focuses():
    cfg = small_config(demod_step=0, window=[65535] * 64, sum_shift=0, out_shift=0, samples=160)
    column, row = 8, 9
    x = cfg.grid_x0 + column * cfg.grid_dx
    z = cfg.grid_z0 + row * cfg.grid_dz
    for entry in cfg.angles:
        rf = acq.point_target_rf(cfg, entry, [(x, z, 3000.0)])
        tree = acq.beamform_firing(rf, cfg, entry)
        magnitude = np.hypot(tree[:, 0], tree[:, 1])
        peak = int(np.argmax(magnitude))
        assert peak == acq.walk_position(cfg, column, row)


def test_speed():
    cfg = small_config()
    rng = np.random.default_rng(0)
    rfs = [acq.random_rf(cfg, rng) for _ in cfg.angles]
    start = time.perf_counter()
    acq.acquire_group(rfs, cfg)
    assert time.perf_counter() - start < 0.5


# rf beats and frames

def test_rf_beat_layout():
    cfg = small_config(channels=32, samples=3)
    rf = np.zeros((32, 3, 2), dtype=np.int64)
    rf[17, 2, 0] = -2
    rf[17, 2, 1] = 5
    beats = acq.rf_beats(rf, cfg)
    assert len(beats) == acq.beat_count(cfg) == 6
    assert beats[5] == ((5 << 16) | 0xFFFE) << 32
    assert all(beat == 0 for beat in beats[:5])
    rng = np.random.default_rng(5)
    rf = acq.random_rf(cfg, rng, 32767)
    assert np.array_equal(acq.rf_from_beats(acq.rf_beats(rf, cfg), cfg), rf)
    assert acq.rf_user(5, 9) == 0x59


def test_frame_packing():
    rng = np.random.default_rng(2)
    frame = rng.integers(-32768, 32768, size=(72, 2))
    data = memory.pack_frame(frame)
    assert len(data) == memory.frame_bytes(72) == 512
    assert memory.frame_padding_clear(data, 72)
    assert np.array_equal(memory.unpack_frame(data, 72), frame)
    word = int.from_bytes(data[4:8], "little")
    assert word == (frame[1, 0] & 0xFFFF) | ((frame[1, 1] & 0xFFFF) << 16)
    beats = memory.frame_beats(frame)
    assert len(beats) == 8
    assert beats[1] & 0xFFFFFFFF == int.from_bytes(data[64:68], "little")
    assert memory.frame_bytes(256) == 1024 and memory.frame_bytes(65) == 512


def test_image_packing():
    power = np.linspace(0, 1e9, 100).astype(np.float32)
    data = memory.pack_image(power)
    assert len(data) == memory.image_bytes(100)
    assert np.array_equal(memory.unpack_image(data, 100), power)


# descriptors

def test_descriptor_words():
    descriptor = memory.Descriptor(req_count=0x1100, address=0x2000, irq=True, branch=memory.branch_word(0x350, 3))
    data = descriptor.to_bytes()
    assert data[0:4] == (0x1100 | 1 << 28).to_bytes(4, "little")
    assert int.from_bytes(data[8:12], "little") == 0x353
    assert memory.Descriptor.from_bytes(data) == descriptor
    status = memory.parse_status(0x0100_0100)
    assert status.res_count == 0x100 and status.complete and not status.drop_before and not status.gap
    assert memory.parse_status(0x0600_0000).drop_before
    with pytest.raises(ValueError):
        memory.branch_word(0x358, 1)


def test_program_builder():
    buffers = memory.ring_buffers(0x10000, 256, 5, 2)
    program = memory.build_program(buffers, [0x1000, 0x1400], [3, 2])
    assert program.command_pointer == 0x1003
    assert sorted(program.image) == [0x1000, 0x1010, 0x1020, 0x1400, 0x1410]
    last_of_first = memory.Descriptor.from_bytes(program.image[0x1020])
    assert last_of_first.branch == 0x1402
    assert memory.Descriptor.from_bytes(program.image[0x1000]).branch == 0
    assert memory.Descriptor.from_bytes(program.image[0x1410]).branch == 0
    assert memory.Descriptor.from_bytes(program.image[0x1010]).address == 0x10000 + 2048
    branch_address, branch = memory.append_block(program, 0x1800, memory.ring_buffers(0x20000, 256, 1, 2))
    assert branch_address == 0x1418 and branch == 0x1801
    assert memory.Descriptor.from_bytes(program.image[0x1410]).branch == 0x1801
    assert memory.frame_address(buffers, 2, 256, 3) == 0x10000 + 2048 + 1024
    assert memory.frame_address(buffers, 2, 256, 10) is None


# svd reference

def test_gram_exact():
    rng = np.random.default_rng(11)
    frames = rng.integers(-32768, 32768, size=(8, 128, 2))
    gram_re, gram_im = svd.gram(frames)
    x = frames[..., 0].T.astype(object) + 0
    y = frames[..., 1].T.astype(object) + 0
    for i, j in [(0, 0), (1, 5), (7, 2)]:
        re = sum(x[p, i] * x[p, j] + y[p, i] * y[p, j] for p in range(128))
        im = sum(x[p, i] * y[p, j] - y[p, i] * x[p, j] for p in range(128))
        assert (gram_re[i, j], gram_im[i, j]) == (re, im)
    assert svd.is_hermitian(gram_re, gram_im)
    complex_frames = (frames[..., 0] + 1j * frames[..., 1]).T
    assert np.allclose(gram_re + 1j * gram_im, complex_frames.conj().T @ complex_frames)


def test_gram_range():
    frames = np.full((2, 32768, 2), -32768, dtype=np.int64)
    gram_re, _ = svd.gram(frames)
    assert gram_re[0, 0] == 2 * 32768 * 32768 * 32768
    assert gram_re[0, 0] < 1 << 47


def test_power_doppler_eigh_matches_svd():
    rng = np.random.default_rng(4)
    frames = svd.synthetic_ensemble(256, 16, rng)
    by_eigh = svd.power_doppler_reference(frames, 2, 16, "eigh")
    by_svd = svd.power_doppler_reference(frames, 2, 16, "svd")
    assert svd.nrmse_db(by_eigh, by_svd) < -80


def test_power_doppler_full_range_is_energy():
    rng = np.random.default_rng(9)
    frames = rng.integers(-1000, 1000, size=(8, 64, 2))
    power = svd.power_doppler_reference(frames, 0, 8)
    energy = np.sum(frames.astype(np.float64) ** 2, axis=(0, 2))
    assert np.allclose(power, energy)


def test_power_doppler_rank_one_clutter():
    rng = np.random.default_rng(8)
    spatial = rng.integers(-3000, 3000, size=(64, 2))
    frames = np.stack([spatial] * 8)
    values, _ = svd.eigen_decomposition(frames)
    assert values[0] > 0 and np.all(np.abs(values[1:]) < 1e-6 * values[0])
    assert np.max(svd.power_doppler_reference(frames, 1, 8)) < 1e-6 * np.max(np.sum(spatial ** 2.0, axis=1))


def test_power_doppler_zero_ensemble():
    frames = np.zeros((8, 64, 2), dtype=np.int64)
    assert np.all(svd.power_doppler_reference(frames, 1, 8) == 0)
    assert svd.nrmse_db(np.zeros(64), np.zeros(64)) == float("-inf")


def test_quantized_coefficients_stay_below_target():
    rng = np.random.default_rng(12)
    frames = svd.synthetic_ensemble(256, 32, rng)
    reference = svd.power_doppler_reference(frames, 2, 32)
    quantized = svd.power_doppler_quantized(frames, 2, 32)
    assert svd.nrmse_db(quantized, reference) < -50


def test_nrmse():
    reference = np.ones(100)
    assert abs(svd.nrmse_db(reference * 1.01, reference) + 40) < 1e-9
    assert svd.nrmse_db(np.full(100, np.inf), reference) == float("inf")


def test_fp32_flush():
    bits = np.array([0x00000001, 0x00800000, 0x3F800000], dtype=np.uint32)
    values = svd.fp32_from_bits(bits)
    assert values[0] == 0 and values[1] > 0 and values[2] == 1.0


# filtered ensemble and velocity

def conjugate_case(amplitude):
    # one pixel, N = 2, S = (a, -ia)
    return np.array([[[amplitude, 0]], [[0, -amplitude]]], dtype=np.int64)


def test_filtered_conjugate_one_pixel():
    frames = conjugate_case(4096)
    filtered = svd.filtered_reference(frames, 0, 1)
    assert np.allclose(filtered[0], [4096, -4096j])
    samples = svd.filtered_samples_reference(frames, 0, 1, 0)
    assert samples[0].tolist() == [[4096, 0], [0, -4096]]
    r_re, r_im = svd.lag_one(samples)
    assert (int(r_re[0]), int(r_im[0])) == (0, -4096 * 4096)
    assert int(svd.velocity_codes(samples)[0]) == -16384
    # the same answer through the integer chain, with V = (1, i) / sqrt(2) as the Gram matrix gives it
    vectors = np.array([[1.0], [1.0j]]) / np.sqrt(2.0)
    fixed = svd.filtered_samples_fixed(frames, vectors, 0)
    assert np.max(np.abs(fixed - samples)) <= 1
    assert int(svd.velocity_codes(fixed)[0]) == -16384
    # a reconstruction without the conjugate gives (a, ia) and +pi/2
    unconjugated = (to_complex_pixel(frames) @ vectors) @ vectors.T
    assert np.allclose(unconjugated[0], [4096, 4096j])
    wrong = svd.to_samples(unconjugated, 0)
    assert int(svd.velocity_codes(wrong)[0]) == 16384


def to_complex_pixel(frames):
    return svd.to_complex(frames)


def test_phase_code_rules():
    assert svd.phase_code(0, 0) == 0
    assert svd.phase_code(1, 0) == 0
    assert svd.phase_code(0, 5) == 16384
    assert svd.phase_code(0, -5) == -16384
    assert svd.phase_code(-7, 0) == -32768
    assert svd.phase_code(-10 ** 9, -1) == -32768
    assert svd.phase_code(-10 ** 9, 1) == -32768
    assert svd.phase_code(3, 3) == 8192
    assert svd.code_distance(-32768, 32767) == 1
    assert svd.code_distance(5, -5) == 10


def test_lag_one_exact():
    rng = np.random.default_rng(21)
    samples = rng.integers(-32768, 32768, size=(5, 9, 2))
    r_re, r_im = svd.lag_one(samples)
    for p in range(5):
        x = [complex(int(a), int(b)) for a, b in samples[p]]
        total = sum(x[t + 1] * x[t].conjugate() for t in range(8))
        assert (int(r_re[p]), int(r_im[p])) == (int(total.real), int(total.imag))
    extreme = np.full((1, 200, 2), -32768, dtype=np.int64)
    r_re, r_im = svd.lag_one(extreme)
    assert r_re[0] == 199 * 2 * 32768 ** 2 and r_re[0] < 1 << 39 and r_im[0] == 0


def test_filtered_full_range_is_identity():
    rng = np.random.default_rng(22)
    frames = rng.integers(-2000, 2000, size=(8, 64, 2))
    filtered = svd.filtered_reference(frames, 0, 8)
    assert np.allclose(filtered, svd.to_complex(frames))
    assert np.array_equal(svd.filtered_samples_reference(frames, 0, 8, 0), np.transpose(frames, (1, 0, 2)))


def test_filtered_rank_one_clutter_removed():
    rng = np.random.default_rng(23)
    spatial = rng.integers(-3000, 3000, size=(64, 2))
    frames = np.stack([spatial] * 8)
    samples = svd.filtered_samples_reference(frames, 1, 8, 4)
    assert np.all(samples == 0)
    assert np.all(svd.velocity_codes(samples) == 0)


def test_filtered_power_matches_power_image():
    rng = np.random.default_rng(24)
    frames = svd.synthetic_ensemble(128, 16, rng)
    power = svd.power_doppler_reference(frames, 2, 16)
    assert np.allclose(svd.filtered_power(svd.filtered_reference(frames, 2, 16)), power, rtol=1e-9)


def test_filter_shift_saturates():
    frames = conjugate_case(20000)
    samples = svd.filtered_samples_reference(frames, 0, 1, 2)
    assert samples[0].tolist() == [[32767, 0], [0, -32768]]
    small = svd.filtered_samples_reference(conjugate_case(20000), 0, 1, -16)
    assert small[0].tolist() == [[0, 0], [0, 0]]


def old_chain(frames, vectors, shift):
    # the reconstruction with 3 fraction bits in every coefficient and the filter shift taken from X
    c_re, c_im = svd.filtered_coefficients(frames, vectors, 0)
    v16_re, v16_im = svd.vector_fixed(vectors, 15, -32767, 32767)
    x_re = c_re @ v16_re.T + c_im @ v16_im.T
    x_im = c_im @ v16_re.T - c_re @ v16_im.T
    drop = 18 - shift
    parts = [svd.saturate((x + (1 << (drop - 1))) >> drop, 16) for x in (x_re, x_im)]
    return np.stack(parts, axis=-1)


def test_filtered_coefficient_hand_case():
    # S = (3, 1), V = (0.6, 0.8): V24 = (2516582, 3355443), V16 = (19661, 26214), Y = 10905189
    frames = np.array([[[3, 0]], [[1, 0]]], dtype=np.int64)
    vectors = np.array([[0.6], [0.8]])
    c_re, c_im = svd.filtered_coefficients(frames, vectors, 8)
    assert (int(c_re[0, 0]), int(c_im[0, 0])) == ((10905189 + 1024) >> 11, 0) == (5325, 0)
    x0 = (5325 * 19661 + (1 << 17)) >> 18
    x1 = (5325 * 26214 + (1 << 17)) >> 18
    assert (x0, x1) == (399, 532)
    assert svd.filtered_samples_fixed(frames, vectors, 8).tolist() == [[[399, 0], [532, 0]]]
    # with 3 fraction bits the coefficient is 21 (2.625 for 2.6), and frame 0 comes out as 403
    assert old_chain(frames, vectors, 8).tolist() == [[[403, 0], [538, 0]]]
    assert svd.to_samples(svd.to_complex(frames) @ vectors @ vectors.T, 8).tolist() == [[[399, 0], [532, 0]]]


def test_filtered_coefficient_saturates():
    # V = (2^-7, sqrt(1 - 2^-14)): V24 = (32768, 4194176), V16 = (256, 32767); S = (0, 64) gives Y = 268427264,
    # which fits 24 bits with 17 fraction bits but not with 18
    vectors = np.array([[2.0 ** -7], [np.sqrt(1.0 - 2.0 ** -14)]])
    for sign in (1, -1):
        frames = np.array([[[0, 0]], [[64 * sign, 0]]], dtype=np.int64)
        c_re, _ = svd.filtered_coefficients(frames, vectors, 14)
        assert int(c_re[0, 0]) == sign * 8388352
        assert svd.filtered_samples_fixed(frames, vectors, 14)[0, 0].tolist() == [8192 * sign, 0]
        # at s = 15 the coefficient stops at the 24-bit limit, so frame 0 gets half of the 16384 it should
        c_re, _ = svd.filtered_coefficients(frames, vectors, 15)
        assert int(c_re[0, 0]) == (8388607 if sign > 0 else -8388608)
        limit = 32767 if sign > 0 else -32768
        assert svd.filtered_samples_fixed(frames, vectors, 15)[0].tolist() == [[8192 * sign, 0], [limit, 0]]
        exact = svd.to_samples(svd.to_complex(frames) @ vectors @ vectors.T, 15)
        assert abs(int(exact[0, 0, 0]) - 16384 * sign) <= 1 and int(exact[0, 1, 0]) == limit
        assert np.all(svd.filtered_samples_fixed(frames, vectors, -16) == 0)


def test_filtered_shift_zero_keeps_old_chain():
    rng = np.random.default_rng(26)
    changed = 0
    for frames_count, full_scale in ((8, 12000.0), (17, 24000.0), (32, 3000.0)):
        frames = svd.synthetic_ensemble(128, frames_count, rng, full_scale=full_scale)
        vectors = svd.ranked_vectors(frames, 2, frames_count)
        assert np.array_equal(svd.filtered_samples_fixed(frames, vectors, 0), old_chain(frames, vectors, 0))
        changed += int(np.sum(svd.filtered_samples_fixed(frames, vectors, 7) != old_chain(frames, vectors, 7)))
    assert changed > 0


def test_fixed_chain_within_target():
    # the integer chain on float64 eigenvectors keeps a 50 dB ensemble within -50 dB of the float64 one when the
    # clutter fills the sample range
    rng = np.random.default_rng(25)
    for frames_count in (8, 17, 32):
        frames = svd.synthetic_ensemble(256, frames_count, rng, full_scale=24000.0)
        lo, hi = 2, frames_count
        shift = svd.blood_level_shift(frames, lo, hi)
        vectors = svd.ranked_vectors(frames, lo, hi)
        fixed = svd.filtered_samples_fixed(frames, vectors, shift)
        reference = svd.filtered_reference(frames, lo, hi) * 2.0 ** shift
        error = svd.nrmse_db(svd.complex_samples(fixed).view(np.float64), reference.view(np.float64))
        assert error < -50, (frames_count, shift, error)
        codes = svd.velocity_codes(fixed)
        exact = svd.phase_code(*svd.lag_one(fixed))
        assert np.all(svd.code_distance(codes, exact) == 0)


@functools.lru_cache(maxsize=None)
def fixed_chain_figures(pixels, frames_count, draws=20):
    # worst NRMSE and worst phase RMS of the integer chain over the draws, clutter 3,000 RMS, blood 50 dB below
    rng = np.random.default_rng(1000 * pixels + frames_count)
    worst_error, worst_phase, shifts = -np.inf, 0.0, set()
    for _ in range(draws):
        frames = svd.synthetic_ensemble(pixels, frames_count, rng, full_scale=12000.0)
        lo, hi = 2, frames_count
        shift = svd.blood_level_shift(frames, lo, hi)
        shifts.add(shift)
        vectors = svd.ranked_vectors(frames, lo, hi)
        fixed = svd.filtered_samples_fixed(frames, vectors, shift)
        reference = svd.filtered_reference(frames, lo, hi) * 2.0 ** shift
        error = svd.nrmse_db(svd.complex_samples(fixed).view(np.float64), reference.view(np.float64))
        worst_error = max(worst_error, error)

        power = svd.filtered_power(reference)
        strong = power >= power.max() * 10 ** (-20.0 / 10)
        float_samples = svd.filtered_samples_reference(frames, lo, hi, shift)
        lag = svd.lag_one_reference(svd.complex_samples(float_samples))
        phase = svd.phase_error_radians(svd.velocity_codes(fixed)[strong], lag[strong])
        worst_phase = max(worst_phase, float(np.sqrt(np.mean(phase ** 2))))
    return worst_error, worst_phase, sorted(shifts)


ORDINARY_GRIDS = [(64, 8), (64, 32), (256, 8), (256, 32)]


@pytest.mark.parametrize("pixels, frames_count", ORDINARY_GRIDS)
def test_fixed_chain_nrmse_at_ordinary_level(pixels, frames_count):
    error, phase, shifts = fixed_chain_figures(pixels, frames_count)
    print(f"P = {pixels}, N = {frames_count}, shifts {shifts}: NRMSE worst {error:.1f} dB")
    assert error <= -50.0, error


# one draw of the 64-pixel, N = 32 grids has a pixel whose R(1) is small beside its power, and the rounding of
# the 16-bit samples alone moves its phase by several 2^-8 pi
@pytest.mark.parametrize("pixels, frames_count", [
    pytest.param(*grid, marks=pytest.mark.xfail(strict=True, reason="phase limit on small grids"))
    if grid == (64, 32) else grid for grid in ORDINARY_GRIDS])
def test_fixed_chain_phase_at_ordinary_level(pixels, frames_count):
    error, phase, shifts = fixed_chain_figures(pixels, frames_count)
    print(f"P = {pixels}, N = {frames_count}, shifts {shifts}: phase RMS worst {phase / np.pi * 256:.3f} x 2^-8 pi")
    assert phase <= np.pi / 256, phase / np.pi * 256


# the scene of svd_filtered FilteredSmallGridTest (numpy seed 1, N = 8 drawn before N = 32) with exact eigenvectors
# in place of the eigensolver's, which tells a miss of the formats from one of the solver
@pytest.mark.parametrize("frames_count", [8, 32])
def test_small_grid_scene_with_exact_vectors(frames_count):
    rng = np.random.default_rng(1)
    for count in (8, 32):
        frames = svd.synthetic_ensemble(64, count, rng, full_scale=12000.0)
        if count == frames_count:
            break
    lo, hi = 2, frames_count
    shift = svd.blood_level_shift(frames, lo, hi)
    fixed = svd.filtered_samples_fixed(frames, svd.ranked_vectors(frames, lo, hi), shift)
    power = svd.filtered_power(svd.filtered_reference(frames, lo, hi))
    strong = power >= power.max() * 10 ** (-20.0 / 10)
    lag = svd.lag_one_reference(svd.complex_samples(svd.filtered_samples_reference(frames, lo, hi, shift)))
    phase = float(np.sqrt(np.mean(svd.phase_error_radians(svd.velocity_codes(fixed)[strong], lag[strong]) ** 2)))
    print(f"N = {frames_count}, shift {shift}, {int(strong.sum())} pixels: phase RMS {phase / np.pi * 256:.3f} x 2^-8 pi")
    assert phase <= np.pi / 256, phase / np.pi * 256


def test_reconstruction_bound():
    assert svd.reconstruction_extra_cycles(320, 200, 200) == 320 * (100 * 200 + 64)
    assert svd.reconstruction_extra_cycles(4, 9, 3) == 4 * (5 * 128 + 64)


def test_extension_load_figures():
    # full size: Gram 3.2 M and power Doppler 6.4 M cycles per job, a steady sweep of 510,000 cycles, 25
    # ensembles a second over five full-rate contexts, 600 MHz and the 80% load limit
    clock, ensembles, contexts, limit = 600e6, 25, 5, 0.80
    tiles = 20480 // 64
    extra = svd.reconstruction_extra_cycles(tiles, 200, 200)
    assert abs(tiles * 100 * 200 - 6.4e6) < 1 and extra - 6.4e6 == 64 * tiles
    per_context = ensembles / contexts * extra / clock
    assert abs(per_context - 0.053) < 0.001

    def load(sweeps, users):
        return ensembles * (3.2e6 + 6.4e6 + sweeps * 510_000) / clock + users * per_context

    assert load(10, 3) <= limit < load(10, 4)
    assert load(15, 1) <= limit < load(15, 2)
    assert abs(load(10, 3) - 0.77) < 0.005 and abs(load(15, 1) - 0.77) < 0.005


def test_velocity_image_layout():
    assert memory.velocity_bytes(64) == 256 and memory.velocity_bytes(129) == 512
    codes = np.arange(-50, 150)
    data = memory.pack_velocity(codes)
    assert len(data) == memory.velocity_bytes(200)
    assert np.array_equal(memory.unpack_velocity(data, 200), codes)
    assert int.from_bytes(data[64:66], "little") == (codes[32] & 0xFFFF)
    assert not any(data[400:])


def test_image_outcome_with_velocity():
    pixels = 200
    power, speed = memory.image_bytes(pixels), memory.velocity_bytes(pixels)
    assert (power, speed) == (1024, 512)
    both = memory.image_outcome(2048, pixels, True)
    assert both["kind"] == "both" and both["status"] == (2048 - 1536) | memory.STATUS_COMPLETE
    only = memory.image_outcome(1280, pixels, True, drop_before=True)
    assert only["kind"] == "power" and only["skipped"]
    status = memory.parse_status(only["status"])
    assert status.res_count == 256 and status.complete and status.velocity_skipped and status.drop_before
    assert memory.image_outcome(768, pixels, True)["kind"] == "dropped"
    assert memory.image_outcome(1024, pixels, False)["status"] == memory.STATUS_COMPLETE


def test_block_layout():
    rng = np.random.default_rng(27)
    samples = rng.integers(-32768, 32768, size=(70, 5, 2))
    blocks = memory.filtered_blocks(samples)
    assert len(blocks) == 2 and np.all(blocks[1][6:] == 0)
    data = memory.pack_block(blocks[0])
    assert len(data) == memory.block_bytes(5) == 1280
    word = int.from_bytes(data[3 * 256 + 4 * 9:3 * 256 + 4 * 9 + 4], "little")
    assert word == (samples[9, 3, 0] & 0xFFFF) | ((samples[9, 3, 1] & 0xFFFF) << 16)
    assert np.array_equal(memory.unpack_block(data, 5), blocks[0])


def filtered_buffers(sizes, irq=False):
    return [memory.Buffer(0x100000 + 0x10000 * k, size, irq) for k, size in enumerate(sizes)]


def test_filtered_fill_never_splits_a_block():
    program = memory.FilteredProgram(filtered_buffers([2560, 4096], irq=True))
    result = program.job(tiles=4, frames=4)
    assert [(p.tile, p.buffer, p.offset) for p in result["placed"]] == [(0, 0, 0), (1, 0, 1024), (2, 1, 0),
                                                                        (3, 1, 1024)]
    assert program.statuses == {0: 512 | memory.STATUS_COMPLETE, 1: 2048 | memory.STATUS_COMPLETE}
    assert program.blocks_written == 4 and program.filter_done == 2 and not program.block_dropped_cause


def test_filtered_job_starts_in_new_buffer():
    program = memory.FilteredProgram(filtered_buffers([8192, 8192, 8192]))
    program.job(tiles=1, frames=8)
    program.job(tiles=1, frames=8)
    assert [(p.job, p.buffer, p.offset) for p in program.placements] == [(0, 0, 0), (1, 1, 0)]
    assert program.statuses[0] == 6144 | memory.STATUS_COMPLETE


def test_filtered_small_buffer_retired_empty():
    program = memory.FilteredProgram(filtered_buffers([1024, 4096]))
    result = program.job(tiles=1, frames=8)
    assert [(p.buffer, p.offset) for p in result["placed"]] == [(1, 0)]
    assert program.statuses == {0: 1024, 1: 2048 | memory.STATUS_COMPLETE}


def test_filtered_end_drops_rest_of_job():
    # N = 16, four tiles, one 4 KB buffer: a wake before tile 2 still leaves tiles 2 and 3 dropped, and the
    # next job starts in the new buffer at tile 0
    program = memory.FilteredProgram(filtered_buffers([4096]))
    result = program.job(tiles=4, frames=16, wakes={2: filtered_buffers([16384])[0:1]})
    assert [p.tile for p in result["placed"]] == [0] and result["dropped"] == [1, 2, 3]
    assert program.statuses == {0: memory.STATUS_COMPLETE}
    assert program.blocks_dropped == 3 and program.block_dropped_cause
    result = program.job(tiles=4, frames=16)
    assert [(p.tile, p.buffer, p.offset) for p in result["placed"]] == [(t, 1, 4096 * t) for t in range(4)]
    assert program.statuses[1] == memory.STATUS_COMPLETE | memory.STATUS_DROP_BEFORE


def test_filtered_wake_before_drop_continues():
    program = memory.FilteredProgram(filtered_buffers([4096]))
    result = program.job(tiles=3, frames=16, wakes={1: filtered_buffers([8192])[0:1]})
    assert [(p.tile, p.buffer) for p in result["placed"]] == [(0, 0), (1, 1), (2, 1)]
    assert program.blocks_dropped == 0


def test_filtered_hold_limit_cut():
    program = memory.FilteredProgram(filtered_buffers([16384, 16384]))
    result = program.job(tiles=3, frames=8, cut_at=1)
    assert [p.tile for p in result["placed"]] == [0] and result["dropped"] == [1, 2]
    assert program.statuses == {0: (16384 - 2048) | memory.STATUS_COMPLETE | memory.STATUS_DROP_BEFORE}
    result = program.job(tiles=3, frames=8)
    assert [p.buffer for p in result["placed"]] == [1, 1, 1]
    assert program.statuses[1] == (16384 - 3 * 2048) | memory.STATUS_COMPLETE


def test_filtered_abort_writes_no_status():
    program = memory.FilteredProgram(filtered_buffers([16384]))
    result = program.job(tiles=4, frames=8, stop_after=2)
    assert result["aborted"] and [p.tile for p in result["placed"]] == [0, 1]
    assert program.statuses == {} and program.blocks_written == 2
    result = program.job(tiles=2, frames=8)
    assert [(p.buffer, p.offset) for p in result["placed"]] == [(0, 0), (0, 2048)]


# ingress pairing rules

def ingress_run(grants, packets, timeout=100, count=4, end=None):
    records = [ingress.GrantRecord(ctx, angle, cycle) for ctx, angle, cycle in grants]
    beats = []
    for start, user, length, last in packets:
        beats += [(start + k, user, int(last and k == length - 1)) for k in range(length)]
    model = ingress.Ingress({0: count, 1: count}, timeout)
    return records, model.run(records, beats, end if end is not None else (beats[-1][0] if beats else 0) + 1)


def test_ingress_newer_grant_retires_older():
    records, result = ingress_run([(0, 0, 10), (0, 1, 12)], [(20, acq.rf_user(0, 1), 4, True)])
    assert (records[0].outcome, records[0].done) == ("lost", 20)
    assert (records[1].outcome, records[1].done) == ("full", 23)
    assert result.lost == {0: 1} and result.discarded == {}


def test_ingress_other_context_untouched():
    records, result = ingress_run([(1, 0, 10), (0, 1, 12)], [(20, acq.rf_user(0, 1), 4, True)], end=60)
    assert records[0].outcome == "outstanding" and records[1].outcome == "full"


def test_ingress_overlong_counts_once():
    records, result = ingress_run([(0, 0, 10), (0, 1, 11)],
                                  [(20, acq.rf_user(0, 0), 7, True), (27, acq.rf_user(0, 1), 4, True)])
    assert (records[0].outcome, records[0].done) == ("lost", 23)
    assert records[1].outcome == "full"
    assert result.lost == {0: 1} and result.discarded == {0: 1}


def test_ingress_short_by_tlast_and_by_user_change():
    records, result = ingress_run([(0, 0, 10), (0, 1, 11)],
                                  [(20, acq.rf_user(0, 0), 2, True), (30, acq.rf_user(0, 1), 2, False),
                                   (32, acq.rf_user(1, 3), 1, True)])
    assert (records[0].done, records[1].done) == (21, 32)
    assert result.lost == {0: 2} and result.discarded == {0: 2, 1: 1}


def test_ingress_timeout_boundary():
    records, _ = ingress_run([(0, 0, 10), (0, 1, 10)], [(110, acq.rf_user(0, 0), 4, True)], end=400)
    assert records[0].outcome == "full"
    assert (records[1].outcome, records[1].done) == ("lost", 110)
    records, _ = ingress_run([(0, 0, 10)], [(111, acq.rf_user(0, 0), 4, True)], end=400)
    assert (records[0].outcome, records[0].done) == ("lost", 110)


def test_ingress_grantless_packet_closes_after_timeout():
    # an unmatched packet pauses; its resumed beats start a new packet only after more than the timeout
    paused = [(20, acq.rf_user(0, 0), 2, False)]
    records, result = ingress_run([(0, 0, 110)], paused + [(121, acq.rf_user(0, 0), 4, True)], end=400)
    assert (records[0].outcome, records[0].done) == ("lost", 210)
    assert result.lost == {0: 1} and result.discarded == {0: 1}
    records, result = ingress_run([(0, 0, 110)], paused + [(122, acq.rf_user(0, 0), 4, True)], end=400)
    assert records[0].outcome == "full" and result.packets[0].end == 121
    assert result.lost == {} and result.discarded == {0: 1}
    _, result = ingress_run([], paused + [(122, acq.rf_user(0, 0), 2, True)], end=400)
    assert result.discarded == {0: 2}


def test_ingress_overlong_tail_closes_after_timeout():
    records, result = ingress_run([(0, 0, 10), (0, 0, 120)],
                                  [(20, acq.rf_user(0, 0), 6, False), (126, acq.rf_user(0, 0), 4, True)],
                                  end=400)
    assert (records[0].outcome, records[0].done) == ("lost", 23)
    assert records[1].outcome == "full" and result.packets[0].end == 125
    assert result.lost == {0: 1} and result.discarded == {0: 1}


def test_ingress_stalled_tail_closes_after_two_timeouts():
    # the grant is lost at l + T, and the tail ends T cycles later or T cycles after its last late beat
    for resume, new_packet in ((221, False), (222, True)):
        records, result = ingress_run([(0, 0, 10)],
                                      [(20, acq.rf_user(0, 0), 2, False), (resume, acq.rf_user(0, 0), 2, True)],
                                      end=400)
        assert (records[0].outcome, records[0].done) == ("lost", 121)
        assert len(result.packets) == 1 + new_packet and result.discarded == ({0: 1} if new_packet else {})
    records, result = ingress_run([(0, 0, 10)],
                                  [(20, acq.rf_user(0, 0), 2, False), (130, acq.rf_user(0, 0), 1, False),
                                   (231, acq.rf_user(0, 0), 2, True)], end=400)
    assert len(result.packets) == 2 and result.packets[0].end == 230


def test_ingress_in_flight_peak():
    records, result = ingress_run([(0, 0, 10), (0, 1, 11), (0, 2, 12), (0, 0, 21)],
                                  [(15, acq.rf_user(0, 1), 4, True)], end=300)
    records[3].offered = 21
    assert ingress.in_flight_peak(result, 300)[0] == 3
