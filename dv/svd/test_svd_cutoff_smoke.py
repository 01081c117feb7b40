import math
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
for path in (HERE, HERE.parent / "model"):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

import numpy as np  # noqa: E402
import pyuvm  # noqa: E402

from svd_base import NRMSE_LIMIT_DB, SvdTest, rank_one, record  # noqa: E402
from svd_env import ContextSetup  # noqa: E402
from ysr_model import svd as svd_model  # noqa: E402

UNIT_ROUNDOFF = 2.0 ** -24
PHASE_ONE = 1 << 15
PHASE_PROJECT = 5
PHASE_CUTOFF = 7
# both phases wait for store reads, V in the pass and eigenvalues in the scan
STORE_READ_LATENCY = 4
PASS_LATENCY = 31 + STORE_READ_LATENCY
SCAN_LATENCY = 10 + STORE_READ_LATENCY


def log_code(bits):
    if bits >> 31 or (bits >> 23) & 0xFF == 0:
        return 0
    return (bits >> 19) & 0xFFF


def signed16(value):
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


def decide(eigen_bits, phases, frames, lo_bound, hi_bound, adapt):
    codes = [log_code(bits) for bits in eigen_bits[:frames]]
    lo_max = adapt["lo_max"]

    def clutter_passes(rank):
        passes = True
        if adapt.get("depth"):
            passes = passes and codes[0] - codes[rank] >= adapt["clutter_depth"]
        if adapt.get("doppler"):
            passes = passes and abs(phases[rank]) >= adapt["doppler_threshold"]
        return passes

    lo = lo_bound
    if adapt.get("depth") or adapt.get("doppler"):
        lo = next((rank for rank in range(lo_bound, lo_max + 1) if clutter_passes(rank)), lo_max)
    hi = hi_bound
    if adapt.get("floor"):
        floor = max(codes[frames - 1], codes[0] - adapt["floor_depth"])
        hi = next((rank for rank in range(lo + 1, hi_bound) if codes[rank] <= floor + adapt["noise_margin"]),
                  hi_bound)
    return lo, hi


def parse_record(beats):
    data = b"".join(beat.to_bytes(64, "little") for beat in beats)
    words = np.frombuffer(data, dtype="<u4")
    return data, words


def fp32(bits):
    return float(np.array([bits], dtype=np.uint32).view(np.float32)[0])


@pyuvm.test()
class CutoffSmokeTest(SvdTest):
    """One context with every cutoff test on: record layout, the decision rerun on the record, and the image."""

    async def scenario(self):
        adapt = dict(depth=True, doppler=True, floor=True, lo_max=3, clutter_depth=64, floor_depth=320,
                     noise_margin=0, doppler_threshold=3000)
        setup = ContextSetup(4, frames=8, hop=8, lo=0, hi=8, cols=8, rows=8, ring=16, sweeps=15, adapt=adapt)
        sched = self.dut.u_svd.u_sched
        pd = self.dut.u_svd.u_pd
        marks = []

        # cycles of the cutoff phase: its first cycle, the end of the pass, the first projection cycle
        def watch(cycle):
            phase = int(sched.phase_q.value)
            if phase == PHASE_CUTOFF and (not marks or len(marks[-1]) == 3):
                marks.append([cycle])
            if marks and len(marks[-1]) == 1 and int(pd.cutoff_pass_done.value):
                marks[-1].append(cycle)
            if marks and len(marks[-1]) == 2 and phase == PHASE_PROJECT:
                marks[-1].append(cycle)

        self.env.watchers.append(watch)
        await self.start_context(setup, rank_one(self.np_rng, setup), limit=16)
        await self.env.run_until(lambda: len(self.env.sink.images) >= 2 and len(self.env.jobs.chosen) >= 2,
                                 9_070, "two images with records")
        self.env.watchers.clear()

        pairs = math.ceil((adapt["lo_max"] - setup.lo + 1) / 2)
        assert len(marks) == 2 and all(len(mark) == 3 for mark in marks), f"cutoff phases seen: {marks}"
        for first, pass_end, project in marks:
            assert pass_end - first == pairs * setup.frames + PASS_LATENCY, f"pass of {pass_end - first} cycles"
            assert project - pass_end == 2 * setup.frames + SCAN_LATENCY, f"scan of {project - pass_end} cycles"

        frames = setup.frames
        record_bytes = 256 * math.ceil((64 + 8 * frames) / 256)
        results = [entry for entry in self.env.jobs.results if entry[0] == setup.ctx]
        chosen = [(lo, hi) for ctx, lo, hi in self.env.jobs.chosen if ctx == setup.ctx]
        phase_checks = 0
        for index, image in enumerate(self.env.sink.images):
            assert image["with_record"], "image of an adaptive job without a record"
            assert image["record_length"] == record_bytes // 64, f"record announced as {image['record_length']} beats"
            assert len(image["record_beats"]) == record_bytes // 64, f"{len(image['record_beats'])} record beats"
            _, words = parse_record(image["record_beats"])
            lo, hi, count = int(words[0]), int(words[1]), int(words[2])
            assert count == frames, f"record gives N = {count}"
            assert not words[3:16].any(), "record header padding is not zero"
            eigen_bits = [int(words[16 + 2 * k]) for k in range(frames)]
            phases = [signed16(int(words[17 + 2 * k])) for k in range(frames)]
            assert all(int(words[17 + 2 * k]) == phases[k] & 0xFFFFFFFF for k in range(frames)), \
                "phase not sign-extended"
            assert not words[16 + 2 * frames:].any(), "record tail is not zero"
            for rank in range(frames):
                if not setup.lo <= rank <= adapt["lo_max"]:
                    assert phases[rank] == 0, f"phase of rank {rank} outside the candidates"

            # the decision, rerun on the record, and the cutoffs the job reported
            expected = decide(eigen_bits, phases, frames, setup.lo, setup.hi, adapt)
            assert (lo, hi) == expected, f"record gives lo, hi = {lo}, {hi}, the rule gives {expected}"
            assert chosen[index] == (lo, hi), f"chosen cutoffs {chosen[index]} against the record's {(lo, hi)}"

            # eigenvalues in rank order and within the solver's bound of float64
            ensemble = self.env.ensemble(setup.ctx, image["frame"], frames)
            values, vectors = svd_model.eigen_decomposition(ensemble, "eigh")
            _, sweeps, offdiag_bits = results[index]
            padded = frames + frames % 2
            norm = float(values[0])
            offdiag = fp32(offdiag_bits)
            eigen_bound = 8 * sweeps * padded * UNIT_ROUNDOFF * norm + padded * offdiag
            residual = 16 * sweeps * padded * UNIT_ROUNDOFF * norm + padded * offdiag
            measured = np.array([fp32(bits) for bits in eigen_bits])
            assert np.all(np.diff(measured) <= 0.0), "record eigenvalues not in descending order"
            assert np.max(np.abs(measured - values)) <= eigen_bound, "record eigenvalue beyond the solver bound"

            # phases against float64 eigenvectors, on ranks where the stated bound is below pi
            for rank in range(setup.lo, adapt["lo_max"] + 1):
                others = np.delete(values, rank)
                gap = float(np.min(np.abs(values[rank] - others))) - 2 * eigen_bound
                if gap <= 0.0:
                    continue
                angle = math.sqrt(2 * padded) * residual / gap + 8 * sweeps * padded * UNIT_ROUNDOFF
                distance = angle + math.sqrt(2 * frames) * 2.0 ** -15
                spread = distance * (2 + distance)
                vector = vectors[:, rank]
                rho = np.sum(vector[1:] * np.conj(vector[:-1]))
                if spread >= abs(rho):
                    continue
                bound = 2 + PHASE_ONE / math.pi * math.asin(spread / abs(rho))
                reference = round(math.atan2(rho.imag, rho.real) * PHASE_ONE / math.pi)
                error = abs(signed16(phases[rank] - reference))
                assert error <= bound, f"rank {rank} phase {phases[rank]} against {reference}, bound {bound:.0f}"
                phase_checks += 1

            # the image at the recorded cutoffs
            at_cutoffs = ContextSetup(setup.ctx, frames=frames, hop=setup.hop, lo=lo, hi=hi, cols=setup.cols,
                                      rows=setup.rows)
            error, _, _ = self.env.image_error(image, at_cutoffs)
            assert error <= NRMSE_LIMIT_DB, f"image at the recorded cutoffs {error:.1f} dB"
            record("svd_cutoff_smoke", f"job {index}: lo {lo} hi {hi}, image {error:.1f} dB")
        assert phase_checks > 0, "no candidate phase had a bound below pi"
