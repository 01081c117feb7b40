import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

from ysr_model import preempt, svd  # noqa: E402
from ysr_model.preempt import ContextState, Suspended  # noqa: E402


# save area size

@pytest.mark.parametrize("frames, area, unpadded", [(200, 482_048, 481_856), (256, 788_736, None),
                                                    (32, 12_800, None), (8, 1_280, None), (7, 1_280, None)])
def test_save_area_size(frames, area, unpadded):
    assert preempt.save_bytes(frames) == area
    if unpadded is not None:
        assert preempt.image_bytes_unpadded(frames) == unpadded


def test_save_beats_full_size():
    assert preempt.save_beats(200) == 7_532


def chunks_by_width(frames, width=9):
    # the same count with the truncations of a (2 x width + 1)-bit datapath
    mask = (1 << (2 * width + 1)) - 1
    count = ((frames + 1) >> 1) & mask
    blocks = (((count * (count + 1)) >> 1) + count * count) & mask
    return ((blocks + 7) >> 3) + 1


@pytest.mark.parametrize("frames", range(2, 257))
def test_save_chunks_every_size(frames):
    assert preempt.save_chunks(frames) == chunks_by_width(frames)


def test_block_order():
    order = preempt.block_order(8)
    assert order[:5] == [("A", 0, 0), ("A", 0, 1), ("A", 0, 2), ("A", 0, 3), ("A", 1, 1)]
    assert order[9] == ("A", 3, 3)
    assert order[10] == ("V", 0, 0)
    assert len(order) == 10 + 16


# exact header values

@pytest.mark.parametrize("value", [0, 1, -1, 3, 2 ** 24 - 1, 2 ** 24 + 1, 2 ** 24 + 3, 2 ** 40 + 12345,
                                   -(2 ** 47) + 17, 123456789012])
def test_int_to_fp32_against_numpy(value):
    assert preempt.int_to_fp32(value) == int(np.array([float(value)], dtype=np.float32).view(np.uint32)[0])


def test_int_to_fp32_ties_to_even_beyond_float64():
    # 2^60 + 2^36 lies halfway between two FP32 values; a detour through float64 keeps it exact here, but
    # 2^60 + 2^36 + 1 must round up, which float64 cannot represent
    assert preempt.int_to_fp32(2 ** 60 + 2 ** 36) == preempt.fp32_round(2.0 ** 60)
    assert preempt.int_to_fp32(2 ** 60 + 2 ** 36 + 1) == preempt.fp32_round(2.0 ** 60) + 1


def test_levels_are_one_rounded_product():
    trace = preempt.fp32_round(3.0)
    third = preempt.fp32_round(1.0 / 3.0)
    assert preempt.fp32_multiply(third, trace) == preempt.fp32_round(float(np.float32(1.0 / 3.0)) * 3.0)
    assert preempt.fp32_multiply(0, trace) == 0
    assert preempt.fp32_multiply(0x00000001, trace) == 0


# image build, parse and store check

def solver_like_state(frames, seed=3, sweeps=1):
    rng = np.random.default_rng(seed)
    ensemble = rng.integers(-2000, 2001, size=(frames, 64, 2))
    gram_re, gram_im = svd.gram(ensemble)
    matrix = preempt.converted_gram(gram_re, gram_im, frames)
    size = preempt.padded(frames)
    # a unitary V near the solver's own: eigenvectors of a slightly disturbed G, rounded to FP32
    disturbed = matrix[:frames, :frames] + 1e-3 * np.abs(matrix).max() * np.diag(rng.standard_normal(frames))
    vectors = np.eye(size, dtype=np.complex128)
    vectors[:frames, :frames] = np.linalg.eigh(disturbed)[1]
    if sweeps % 2:
        vectors = vectors[:, ::-1]
    v64 = vectors.astype(np.complex64)
    a64 = (v64.astype(np.complex128).conj().T @ matrix @ v64.astype(np.complex128)).astype(np.complex64)
    a_store = np.array([[preempt.entry_bits(a64[i, j]) for j in range(size)] for i in range(size)], dtype=np.uint32)
    v_store = np.array([[preempt.entry_bits(v64[i, j]) for j in range(size)] for i in range(size)], dtype=np.uint32)
    header = preempt.expected_header(5, 96, frames, sweeps, gram_re, 0x2B8CBCCC, 0x33D6BF95)
    return header, a_store, v_store, gram_re, gram_im


@pytest.mark.parametrize("frames", [8, 7, 32])
def test_image_round_trip(frames):
    header, a_store, v_store, gram_re, gram_im = solver_like_state(frames)
    data = preempt.build_image(header, a_store, v_store)
    assert len(data) == preempt.save_bytes(frames)
    image = preempt.parse_image(data, frames)
    assert image.problems == []
    assert preempt.check_header(image.header, header) == []
    size = preempt.padded(frames)
    upper = np.triu(np.ones((size, size), dtype=bool))
    upper[1::2, 0::2] &= ~np.eye(size, dtype=bool)[1::2, 0::2]
    assert np.array_equal(image.v_store, v_store)
    assert np.array_equal(image.a_store[upper], a_store[upper])
    assert preempt.check_store(image, gram_re, gram_im, frames) == []


def test_store_check_finds_a_changed_entry():
    frames = 8
    header, a_store, v_store, gram_re, gram_im = solver_like_state(frames)
    v_store[2, 3, 0] ^= 0x00400000
    image = preempt.parse_image(preempt.build_image(header, a_store, v_store), frames)
    assert any("unitary" in problem for problem in preempt.check_store(image, gram_re, gram_im, frames))


def test_store_check_finds_a_stale_a():
    frames = 8
    header, a_store, v_store, gram_re, gram_im = solver_like_state(frames)
    a_store[0, 1] = a_store[0, 3]
    image = preempt.parse_image(preempt.build_image(header, a_store, v_store), frames)
    assert any("V^H G V" in problem for problem in preempt.check_store(image, gram_re, gram_im, frames))


def test_layout_problems_are_reported():
    frames = 8
    header, a_store, v_store, _, _ = solver_like_state(frames)
    data = bytearray(preempt.build_image(header, a_store, v_store))
    data[preempt.HEADER_BYTES + 16] = 1
    data[-1] = 1
    data[0x40] = 1
    problems = preempt.parse_image(bytes(data), frames).problems
    assert len(problems) == 3


def test_header_mismatch_is_reported():
    header = preempt.Header(context=3, ensemble=32, frames=32, sweeps=2, steps=64)
    seen = preempt.Header.from_bytes(preempt.Header(context=3, ensemble=32, frames=32, sweeps=1,
                                                    steps=64).to_bytes())
    assert preempt.check_header(seen, header) == ["header SWEEPS 0x1, expected 0x2"]


# run check

def test_run_check_save():
    base, limit = 0x100000, 0x200000
    area = preempt.save_bytes(32)
    assert not preempt.refuse_save(False, 0x17, 32, base, limit, 0)
    assert not preempt.refuse_save(True, limit - area, 32, base, limit, 2)
    assert preempt.refuse_save(True, limit - area + 256, 32, base, limit, 8)
    assert preempt.refuse_save(True, base - 256, 32, base, limit, 8)
    assert preempt.refuse_save(True, base + 64, 32, base, limit, 8)
    assert preempt.refuse_save(True, base, 32, base, limit, 1)
    assert preempt.refuse_save(True, base, 32, base, limit, 0)


# decision and selection

def contexts(**changes):
    running = ContextState(1, weight=1, virtual=1000, preemptible=True)
    other = ContextState(2, weight=8, virtual=1000, ready=1)
    for name, value in changes.items():
        setattr(other, name, value)
    return running, [running, other]


def test_decision_slack_boundary():
    running, states = contexts()
    slack = 4
    needed = slack * preempt.stride(1)
    assert preempt.decide(running, needed, states, True, slack) == "slack"
    assert preempt.decide(running, needed + 1, states, True, slack) == "preempted"


def test_decision_without_a_point_or_permission():
    running, states = contexts()
    assert preempt.decide(running, 10 ** 9, states, True, 0, sweeps_done=2, sweep_limit=2) == "last_sweep"
    assert preempt.decide(running, 10 ** 9, states, True, 0, stopped=True) == "last_sweep"
    assert preempt.decide(running, 10 ** 9, states, True, 0, sweeps_done=1, sweep_limit=0) == "last_sweep"
    assert preempt.decide(running, 10 ** 9, states, False, 0) == "disabled"
    assert preempt.decide(running, 10 ** 9, states, True, 0, cut=True) == "cut"
    running.preemptible = False
    assert preempt.decide(running, 10 ** 9, states, True, 0) == "disabled"


def test_decision_needs_a_selectable_context():
    for change in (dict(ready=0), dict(dead=True), dict(run=False), dict(stopping=True), dict(settled=False),
                   dict(suspended=Suspended(0, 1, answered=False))):
        running, states = contexts(**change)
        assert preempt.decide(running, 10 ** 9, states, True, 0) == "none_selectable", change


def test_suspended_job_is_a_ready_ensemble():
    # fault 24: a resumable job makes its context selectable and backlogged with no ready ensemble
    state = ContextState(3, ready=0, suspended=Suspended(0, 1, answered=True))
    assert state.selectable()
    assert state.backlogged()
    unanswered = ContextState(3, ready=2, suspended=Suspended(0, 1, answered=False))
    assert not unanswered.selectable()
    assert unanswered.backlogged()
    chosen, how = preempt.select([ContextState(1, virtual=50, ready=1), state])
    assert chosen is state and how == "resume"


def test_selection_ties_to_lower_context():
    first = ContextState(4, virtual=7, ready=1)
    second = ContextState(2, virtual=7, suspended=Suspended(0, 1, answered=True))
    chosen, how = preempt.select([first, second])
    assert chosen is second and how == "resume"


def test_lift_counts_a_suspended_context():
    suspended = ContextState(1, virtual=900, suspended=Suspended(0, 1, answered=False))
    joining = ContextState(2, virtual=100, ready=1)
    assert preempt.lift(joining, [suspended, joining]) == 900


def test_accounting_adds_up():
    account = preempt.JobAccount(weight=3)
    applied = account.suspend(1_000) + account.suspend(2_500) + account.finish(777)
    assert applied == account.total_charge() == preempt.charge(account.engine_cycles(), 3)


# timing

def test_timing_figures_full_size():
    save = preempt.save_cycles_max(200, 8, 100)
    restore = preempt.restore_cycles_max(200, 8, 100)
    assert 24_700 <= save <= 24_800
    assert 24_900 <= restore <= 25_000
    assert preempt.restore_cycles_min(200) == 10_000
    # one preemption against a 510,000-cycle sweep
    assert 0.09 < (save + restore) / 510_000 < 0.10


def test_restore_read_limit_is_capped():
    assert preempt.restore_cycles_max(32, 31, 100) == preempt.restore_cycles_max(32, 16, 100)
    assert preempt.save_cycles_max(32, 0, 100) == preempt.save_cycles_max(32, 1, 100)


def test_wait_bound():
    assert preempt.wait_bound(30_000, 4_000, 1_000, 20_000) == 30_016
    assert preempt.wait_bound(3_000, 4_000, 1_000, 2_000) == 5_016
    assert preempt.wait_bound(0, 0, 0, 0, preemption_points=False, whole_job=50_000) == 50_016


# stream hold limit of a save (fault 22)

def test_save_not_cut_per_burst_at_full_size():
    assert not preempt.save_cut(200, 8, 100)
    assert preempt.save_cut(200, 8, 100, per_burst=False)


def test_save_not_cut_per_burst_at_test_size():
    assert not preempt.save_cut(32, 8, 100)
    assert preempt.save_cut(32, 8, 100, per_burst=False)


def test_save_cut_only_at_a_faulty_latency():
    assert not preempt.save_cut(32, 2, 250)
    assert preempt.save_cut(32, 2, 270)
