import numpy as np
import pyuvm

import jacobi_ref
from jacobi_env import DEFAULT_TOLERANCE, MASK48, JacobiTest, from_fp32

# eigenvalue resolution of the solver, relative to the largest eigenvalue
RESOLUTION = 2.0 ** -20
# cycles from a run clear to the kill of the solver
RUN_CLEAR_DELAY = 2


@pyuvm.test()
class GramPortRoundTrip(JacobiTest):
    """Gram writes of (i, j) and (i + 1, j) read back at the port latency"""

    expected_cycles = {16: 80, 4: 80}
    checks_own_results = True

    async def scenario(self):
        size = 10
        g_re = [[int(self.rng.integers(-(1 << 47), 1 << 47)) for _ in range(size)] for _ in range(size)]
        g_im = [[int(self.rng.integers(-(1 << 47), 1 << 47)) for _ in range(size)] for _ in range(size)]
        await self.bench.load_gram(g_re, g_im, size)
        requests = [(row, col) for row in range(0, size, 2) for col in range(row, size)]
        answers = await self.bench.read_gram(requests)
        for (row, col), words in zip(requests, answers):
            for offset in range(2):
                i = row + offset
                if i < size:
                    want = ((g_im[i][col] & MASK48) << 48) | (g_re[i][col] & MASK48)
                    assert words[offset] == want, f"gram entry ({i},{col})"


@pyuvm.test()
class RandomEnsembles(JacobiTest):
    """random 16+16-bit ensembles, even and odd sizes"""

    expected_cycles = {16: 25_300, 4: 25_800}
    seed = 11

    async def scenario(self):
        for size in (8, 13, 16):
            await self.solve_case(size, "random", name=f"random_{size}")


@pyuvm.test()
class SmallEnsembles(JacobiTest):
    """sizes where an odd step has no pair, one pair or one partial group of four"""

    expected_cycles = {16: 15_700, 4: 15_800}
    seed = 24

    async def scenario(self):
        for size in (2, 3, 4, 5, 6, 7):
            await self.solve_case(size, "random", name=f"random_{size}")


@pyuvm.test()
class RandomEnsemble32(JacobiTest):
    """the largest size in CI, where diagonal write-backs share cycles with V items"""

    expected_cycles = {16: 27_800, 4: 59_200}
    seed = 12

    async def scenario(self):
        _, result = await self.solve_case(32, "random", pixels=96, name="random_32")
        # a 7-sweep job must fit the 26,600 cycles in which 32 frames of a 16x16 grid with 3 angles are made
        job = 7 * result["stat_cycles"] / result["sweeps"]
        lanes = int(self.dut.rot_lanes.value)
        if lanes == 16:
            assert job <= 26_600, f"a 7-sweep job at N = 32 takes {job:.0f} cycles, above 26,600"
        else:
            # the budget is set for the full-size build; a reduced build's figure is only reported
            self.dut._log.info("a 7-sweep job at N = 32 takes %.0f cycles with %d lanes (no target)", job, lanes)


@pyuvm.test()
class RepeatedEigenvalues(JacobiTest):
    """equal diagonals give exact 45-degree rotations; rank one gives a repeated zero eigenvalue"""

    expected_cycles = {16: 9_780, 4: 9_910}
    seed = 13

    async def scenario(self):
        _, result = await self.solve_case(8, "rank_one", name="rank_one_8")
        # every diagonal is equal in the first step, so its four rotations are exact 45-degree rotations
        assert result["equal"] >= 4
        _, result = await self.solve_case(12, "permuted", name="permuted_12")
        assert result["equal"] >= 6


@pyuvm.test()
class AllZeroEnsemble(JacobiTest):
    """all-zero Gram matrix: every pair skipped, one sweep, identity eigenvectors"""

    expected_cycles = {16: 1_290, 4: 1_310}
    seed = 14

    async def scenario(self):
        size = 9
        _, result = await self.solve_case(size, "zero", name="zero_9")
        padded = size + 1
        assert result["sweeps"] == 1
        assert result["offdiag"] == 0
        assert result["skips"] == padded * (padded - 1) // 2
        # every diagonal is zero, but a skipped pair is not a rotation, so none counts as a 45-degree one
        assert result["equal"] == 0


@pyuvm.test()
class DiagonalGram(JacobiTest):
    """frames on disjoint pixels: already diagonal, every pair skipped"""

    expected_cycles = {16: 1_310, 4: 1_330}
    seed = 15

    async def scenario(self):
        size = 10
        _, result = await self.solve_case(size, "orthogonal", name="diagonal_10")
        assert result["sweeps"] == 1
        assert result["skips"] == size * (size - 1) // 2
        assert result["equal"] == 0


@pyuvm.test()
class Clutter50dB(JacobiTest):
    """rank-one clutter 50 dB above random blood"""

    expected_cycles = {16: 9_120, 4: 9_330}
    seed = 16

    async def scenario(self):
        await self.solve_case(16, "clutter", pixels=128, name="clutter_16")


@pyuvm.test()
class ThresholdAndTolerance(JacobiTest):
    """sweeps and skips against a float64 model of the ordering, skip and stop rules"""

    expected_cycles = {16: 6_660, 4: 6_760}
    seed = 17

    async def scenario(self):
        size = 12
        re, im = jacobi_ref.ensemble(self.rng, 64, size, "random")
        g_re, g_im = jacobi_ref.gram(re, im)
        matrix = jacobi_ref.as_complex(g_re, g_im)
        threshold = 1e-6
        tolerance = 1e-4
        model_sweeps, model_skips, _ = jacobi_ref.odd_even_model(matrix, threshold, tolerance, 8)
        await self.bench.load_gram(g_re, g_im, size)
        result = await self.bench.run(size, threshold=threshold, tolerance=tolerance, sweep_limit=8)
        self.dut._log.info("model %d sweeps %d skips, design %d sweeps %d skips", model_sweeps, model_skips,
                           result["sweeps"], result["skips"])
        assert abs(result["sweeps"] - model_sweeps) <= 1
        assert result["skips"] > 0
        padded = size + (size % 2)
        assert abs(result["skips"] - model_skips) <= padded * (padded - 1) // 2, "skips differ by more than a sweep"
        diag, vectors = await self.bench.read_results(size)
        self.env.scoreboard.decomposition(matrix, diag, vectors, result["sweeps"], from_fp32(result["offdiag"]))
        values = np.linalg.eigvalsh(matrix)
        trace = float(np.real(np.trace(matrix)))
        # skipped pairs leave up to threshold x trace off the diagonal
        assert np.abs(np.sort(diag) - values).max() <= size * max(threshold, tolerance) * trace


@pyuvm.test()
class SkippedPairsKeepTheirElement(JacobiTest):
    """a threshold above every off-diagonal element skips all pairs and leaves A as it was"""

    expected_cycles = {16: 1_850, 4: 1_860}
    seed = 21
    checks_own_results = True

    async def scenario(self):
        size = 8
        re, im = jacobi_ref.ensemble(self.rng, 64, size, "random")
        g_re, g_im = jacobi_ref.gram(re, im)
        matrix = jacobi_ref.as_complex(g_re, g_im)
        await self.bench.load_gram(g_re, g_im, size)
        result = await self.bench.run(size, threshold=1.0, tolerance=1e-7, sweep_limit=2)
        assert result["sweeps"] == 2
        assert result["skips"] == 2 * size * (size - 1) // 2
        diag, vectors = await self.bench.read_results(size)
        assert np.array_equal(vectors, np.eye(size))
        assert np.allclose(diag, np.real(np.diag(matrix)), rtol=2 ** -23, atol=0)


@pyuvm.test()
class SweepLimitReached(JacobiTest):
    """tolerance zero runs to the sweep limit"""

    expected_cycles = {16: 2_680, 4: 2_710}
    seed = 18

    async def scenario(self):
        _, result = await self.solve_case(8, "random", tolerance=0.0, sweep_limit=3, name="limit_8")
        assert result["sweeps"] == 3


@pyuvm.test()
class KillAndRestart(JacobiTest):
    """kill stops within a few cycles, and the next jobs are correct"""

    expected_cycles = {16: 4_880, 4: 4_930}
    seed = 19

    async def scenario(self):
        size = 8
        re, im = jacobi_ref.ensemble(self.rng, 64, size, "random")
        g_re, g_im = jacobi_ref.gram(re, im)
        await self.bench.load_gram(g_re, g_im, size)
        result = await self.bench.run(size, kill_after=500)
        assert result["kind"] == "stopped"
        assert result["cycles"] <= 500 + 4, "kill took more than a few cycles"
        await self.bench.load_gram(g_re, g_im, size)
        result = await self.bench.run(size, kill_after=10)
        assert result["kind"] == "stopped"
        assert result["cycles"] <= 10 + 4, "kill took more than a few cycles"
        matrix = jacobi_ref.as_complex(g_re, g_im)
        await self.bench.load_gram(g_re, g_im, size)
        result = await self.bench.run(size)
        assert result["kind"] == "done"
        diag, vectors = await self.bench.read_results(size)
        self.env.scoreboard.decomposition(matrix, diag, vectors, result["sweeps"], from_fp32(result["offdiag"]))


@pyuvm.test()
class StopAtTheEnd(JacobiTest):
    """a kill or a run clear swept cycle by cycle across the end of a job: exactly one ending, the one of the
    rule"""

    seed = 31

    async def scenario(self):
        problems = []
        for size, sweep_limit in ((2, 2), (2, 3), (3, 2), (3, 3)):
            re, im = jacobi_ref.ensemble(self.rng, 64, size, "random")
            g_re, g_im = jacobi_ref.gram(re, im)
            matrix = jacobi_ref.as_complex(g_re, g_im)
            name = f"{size} frames, {sweep_limit} sweeps"

            async def job(kill_at=None):
                await self.bench.start()
                await self.bench.load_gram(g_re, g_im, size)
                pulses, result = await self.bench.endings(size, tolerance=0, sweep_limit=sweep_limit,
                                                          kill_at=kill_at)
                if result is not None:
                    diag, vectors = await self.bench.read_results(size)
                    self.env.scoreboard.decomposition(matrix, diag, vectors, result["sweeps"],
                                                      from_fp32(result["offdiag"]))
                return pulses

            pulses = await job()
            assert [kind for kind, _ in pulses] == ["done"], f"{name}: {pulses} with no stop"
            done_at = pulses[0][1]
            last = done_at - 1

            # The scheduler takes a run clear in the cycle after it and aborts the solver one cycle later, in
            # ranking as in the Jacobi phase, so a run clear reaches the solver as a kill two cycles late.
            for action, delay in (("kill", 0), ("run clear", RUN_CLEAR_DELAY)):
                for at in range(last - 8, last + 3):
                    kill_at = at + delay
                    want = [("stopped", kill_at + 1)] if kill_at <= last else [("done", done_at)]
                    got = await job(kill_at)
                    if got != want:
                        problems.append(f"{name}, {action} {at - last:+d} cycles from the last cycle: {got}, "
                                        f"{want} expected")
        assert not problems, "; ".join(problems)


@pyuvm.test()
class EigenvalueResolution(JacobiTest):
    """eigenvalues spread from lambda_0 to below 2^-20 lambda_0, against float64 at the resolution"""

    expected_cycles = {16: 24_800, 4: 25_300}
    seed = 25

    def spectra(self):
        # a geometric curve through the resolution, and clutter over blood, noise near the resolution and a
        # tail below it
        yield "geometric_8", 2.0 ** -np.linspace(0, 28, 8)
        yield "clutter_16", np.concatenate([[1.0, 0.3], 1e-4 * 10 ** (-0.2 * np.arange(5)),
                                            2.0 ** -np.array([19.0, 19.5, 20.0, 20.5, 21.0, 22.0]),
                                            [2.0 ** -24, 2.0 ** -30, 0.0]])
        yield "close_pairs_12", np.concatenate([[1.0, 0.5], np.repeat(2.0 ** -np.arange(14.0, 23.0, 2.0), 2)[:10]
                                                * (1 + 2.0 ** -4 * np.tile([0.0, 1.0], 5))])

    async def scenario(self):
        worst = {}
        for name, values in self.spectra():
            size = len(values)
            g_re, g_im = jacobi_ref.spectrum_gram(self.rng, values)
            matrix = jacobi_ref.as_complex(g_re, g_im)
            await self.bench.start()
            await self.bench.load_gram(g_re, g_im, size)
            result = await self.bench.run(size, sweep_limit=10)
            assert result["kind"] == "done"
            diag, vectors = await self.bench.read_results(size)
            self.env.scoreboard.decomposition(matrix, diag, vectors, result["sweeps"], from_fp32(result["offdiag"]))

            reference, reference_vectors = np.linalg.eigh(matrix)
            reference, reference_vectors = reference[::-1], reference_vectors[:, ::-1]
            order = np.argsort(-diag, kind="stable")
            largest = reference[0]
            errors = np.abs(diag[order] - reference) / largest
            resolved = reference >= RESOLUTION * largest
            # angle of each returned column to the float64 eigenvector, and the distance to the nearest
            # other eigenvalue
            columns = vectors[:, order] / np.linalg.norm(vectors[:, order], axis=0)
            overlap = np.abs(np.sum(reference_vectors.conj() * columns, axis=0))
            sines = np.sqrt(np.clip(1 - overlap ** 2, 0, None))
            gaps = np.array([np.min(np.abs(np.delete(reference, k) - reference[k])) for k in range(size)]) / largest
            self.dut._log.info("%s: %d sweeps; eigenvalue error in units of 2^-20 lambda_0, rank by rank: %s",
                               name, result["sweeps"], " ".join(f"{e / RESOLUTION:.3g}" for e in errors))
            self.dut._log.info("%s: relative eigenvalues %s", name, " ".join(f"{v:.3g}" for v in reference / largest))
            self.dut._log.info("%s: sine to float64 x gap / lambda_0, rank by rank: %s", name,
                               " ".join(f"{s * g:.3g}" for s, g in zip(sines, gaps)))
            assert (~resolved).any() and resolved.sum() >= 2, f"{name}: the spectrum does not reach both sides"
            worst[name] = (float(errors[resolved].max()), float(errors[~resolved].max()))
            assert errors.max() <= RESOLUTION, (f"{name}: eigenvalue error {errors.max() / RESOLUTION:.3g} x 2^-20 "
                                                f"lambda_0 at rank {int(np.argmax(errors))}")
        for name, (above, below) in worst.items():
            self.dut._log.info("%s: worst error %.3g x 2^-20 lambda_0 above the resolution, %.3g below it", name,
                               above / RESOLUTION, below / RESOLUTION)
