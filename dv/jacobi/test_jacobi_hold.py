import hashlib

import cocotb
import numpy as np
import pyuvm
from pyuvm import ConfigDB

import jacobi_ref
from jacobi_env import DEFAULT_TOLERANCE, HeldEnv, JacobiTest, from_fp32, record

# a float64 model differs from the FP32 solver by rounding only, so the saved A and V are compared to it with
# this error per sweep, relative to the norm for A and absolute for V
STATE_FACTOR = 64.0


class HoldTest(JacobiTest):
    """Base of the hold tests: an unheld job gives the results that every held variant must repeat bit for bit."""

    size = 8
    sweep_limit = 8
    threshold = 0.0
    tolerance = DEFAULT_TOLERANCE
    kind = "random"

    def build_phase(self):
        self.dut = cocotb.top
        ConfigDB().set(None, "*", "DUT", self.dut)
        self.env = HeldEnv("env", self)
        self.rng = np.random.default_rng(self.seed)

    def ensemble(self, size, kind=None, amplitude=2000):
        re, im = jacobi_ref.ensemble(self.rng, 8 * size, size, kind or self.kind, amplitude=amplitude)
        g_re, g_im = jacobi_ref.gram(re, im)
        return g_re, g_im, jacobi_ref.as_complex(g_re, g_im)

    async def read_outcome(self, size, result):
        diag, vectors = await self.bench.read_results(size)
        words = np.concatenate([diag.astype(np.float32).view(np.uint32),
                                vectors.astype(np.complex64).view(np.uint32).ravel()])
        keys = ("kind", "sweeps", "offdiag", "steps", "skips", "equal")
        return dict({key: result[key] for key in keys}, diag=diag, vectors=vectors,
                    digest=hashlib.sha256(words.tobytes()).hexdigest()[:16])

    async def reference(self, gram, size=None, sweep_limit=None, tolerance=None):
        """Unheld job from reset, checked against the float64 references."""
        g_re, g_im, matrix = gram
        size = size or self.size
        await self.bench.start()
        await self.bench.load_gram(g_re, g_im, size)
        result = await self.bench.job(size, threshold=self.threshold, tolerance=tolerance or self.tolerance,
                                      sweep_limit=sweep_limit or self.sweep_limit)
        assert result["kind"] == "done"
        outcome = await self.read_outcome(size, result)
        self.env.scoreboard.decomposition(matrix, outcome["diag"], outcome["vectors"], result["sweeps"],
                                          from_fp32(result["offdiag"]))
        self.dut._log.info("unheld: %d sweeps, %d cycles, digest %s", result["sweeps"], result["stat_cycles"],
                           outcome["digest"])
        return outcome

    def same_outcome(self, got, want, what):
        for key in ("kind", "sweeps", "offdiag", "steps", "skips", "equal", "digest"):
            assert got[key] == want[key], f"{what}: {key} is {got[key]}, unheld {want[key]}"
        assert np.array_equal(got["diag"], want["diag"]) and np.array_equal(got["vectors"], want["vectors"])

    def check_image(self, matrix, result, size, a_words=None, v_words=None):
        """The image against the model: its layout bit for bit from the store as the ports read it, its values
        to rounding from the float64 state after the same sweeps."""
        state = result["holds"][-1]
        image = result["image"]
        blocks = len(jacobi_ref.image_blocks(size))
        assert len(image) == (blocks + 1) // 2, f"{len(image)} beats for {blocks} blocks"
        if a_words is not None:
            expected = jacobi_ref.save_image(a_words, v_words, size)
            assert len(expected) == len(image), f"{len(image)} beats, the store gives {len(expected)}"
            for index, (got, want) in enumerate(zip(image, expected)):
                assert got == want, f"save beat {index} differs from the store read through the ports"
        if blocks % 2:
            assert image[-1] >> 256 == 0, "the high half of the last beat is not zero"
        a_store, v_store, spares = jacobi_ref.unpack_image(image, size)
        assert all(word == 0 for word in spares), "a spare quarter of a diagonal block is not zero"
        padded = size + (size % 2)
        model_a, model_v = jacobi_ref.odd_even_state(matrix, self.threshold, state["sweeps"])
        norm = float(np.linalg.norm(matrix, 2))
        allowance = STATE_FACTOR * state["sweeps"] * padded * jacobi_ref.UNIT_ROUNDOFF
        upper = np.triu(np.ones((padded, padded), dtype=bool))
        a_error = float(np.abs(a_store - model_a)[upper].max())
        v_error = float(np.abs(v_store - model_v).max())
        self.dut._log.info("image after %d sweeps: A within %.3g of the model (norm %.3g), V within %.3g",
                           state["sweeps"], a_error, norm, v_error)
        assert a_error <= allowance * norm, f"saved A differs from the model by {a_error}"
        assert v_error <= allowance, f"saved V differs from the model by {v_error}"
        assert state["steps"] == state["sweeps"] * padded
        trace = float(np.real(np.trace(matrix)))
        assert abs(from_fp32(state["trace"]) - trace) <= trace * 2 ** -23

    async def hold_and_resume(self, gram, hold, size=None, other=None, on_hold="release", save_ready=None,
                              restore_valid=None, check_ports=True):
        """Runs the job with holds until it is done. Every hold is saved, released and resumed from its
        image, with another job on the store in between when other is given."""
        g_re, g_im, matrix = gram
        size = size or self.size
        await self.bench.start()
        await self.bench.load_gram(g_re, g_im, size)
        resume = None
        holds = 0
        while True:
            result = await self.bench.job(size, threshold=self.threshold, tolerance=self.tolerance,
                                          sweep_limit=self.sweep_limit, hold=hold,
                                          save_ready=save_ready, resume=resume, restore_valid=restore_valid)
            if result["kind"] == "done":
                return result, holds
            assert result["kind"] == "held"
            holds += 1
            state = result["holds"][-1]
            self.dut._log.info("held after sweep %d: %d beats in %s cycles", state["sweeps"], len(result["image"]),
                               result["save_cycles"])
            a_words = v_words = None
            if check_ports and holds == 1:
                a_words, v_words = await self.bench.read_store(size)
            self.check_image(matrix, result, size, a_words, v_words)
            if other is not None:
                o_re, o_im, o_matrix = other
                await self.bench.load_gram(o_re, o_im, size)
                between = await self.bench.job(size, threshold=self.threshold, tolerance=self.tolerance,
                                               sweep_limit=self.sweep_limit)
                assert between["kind"] == "done"
            resume = (state, result["image"])


@pyuvm.test()
class HoldAndResume(HoldTest):
    """held after sweep 2, another job on the store, then resumed from the saved image: bit-identical"""

    expected_cycles = {16: 43_500}
    seed = 31
    size = 16
    # pairs are skipped from the third sweep on, so a skip level not taken from the saved state changes results
    threshold = 1e-5

    async def scenario(self):
        gram = self.ensemble(self.size)
        # the job in between has a trace a hundred times smaller, and with it its skip and stop levels
        other = self.ensemble(self.size, amplitude=200)
        want = await self.reference(gram)
        assert want["skips"] > 0
        result, holds = await self.hold_and_resume(gram, lambda sweeps: sweeps == 1, other=other)
        assert holds == 1
        self.same_outcome(await self.read_outcome(self.size, result), want, "resumed after sweep 2")


@pyuvm.test()
class HoldEverySweep(HoldTest):
    """held at every sweep boundary, each time saved, overwritten by another job and resumed"""

    expected_cycles = {16: 41_000}
    seed = 32
    size = 10

    async def scenario(self):
        gram = self.ensemble(self.size)
        other = self.ensemble(self.size)
        want = await self.reference(gram)
        assert want["sweeps"] >= 3, f"the unheld job ends after {want['sweeps']} sweeps, too few to hold twice"
        # backpressure on both streams
        pattern = self.rng.integers(0, 2, size=4096)
        result, holds = await self.hold_and_resume(gram, lambda sweeps: True, other=other,
                                                   save_ready=lambda cycle: pattern[cycle % 4096] == 1,
                                                   restore_valid=lambda cycle: pattern[(cycle + 7) % 4096] == 1)
        # a hold request at the last sweep does nothing
        assert holds == want["sweeps"] - 1, f"{holds} holds in {want['sweeps']} sweeps"
        self.same_outcome(await self.read_outcome(self.size, result), want, "resumed at every sweep")


@pyuvm.test()
class HoldThenContinue(HoldTest):
    """a hold cut after a few beats, and one cut at once, continue in place with bit-identical results"""

    expected_cycles = {16: 24_000}
    seed = 33
    size = 12

    async def scenario(self):
        gram = self.ensemble(self.size)
        g_re, g_im, _ = gram
        want = await self.reference(gram)
        for hold_sweep, beats in ((1, 3), (2, 0)):
            await self.bench.start()
            await self.bench.load_gram(g_re, g_im, self.size)
            result = await self.bench.job(self.size, tolerance=self.tolerance, sweep_limit=self.sweep_limit,
                                          hold=lambda sweeps: sweeps == hold_sweep - 1, on_hold="continue",
                                          beats_before=beats, save_ready=lambda cycle: cycle % 3 == 0)
            assert len(result["holds"]) == 1 and result["holds"][0]["sweeps"] == hold_sweep
            assert len(result["image"]) == beats
            self.same_outcome(await self.read_outcome(self.size, result), want, f"cut after sweep {hold_sweep}")


@pyuvm.test()
class HoldOddAndTwo(HoldTest):
    """odd N, whose padded index is saved and restored, and N = 2, whose two blocks are one beat"""

    expected_cycles = {16: 29_500}
    seed = 34

    async def scenario(self):
        for size, sweep in ((13, 2), (2, 1)):
            gram = self.ensemble(size)
            # N = 2 converges in its second sweep, so a third is only reached with tolerance zero
            self.tolerance = 0 if size == 2 else DEFAULT_TOLERANCE
            self.sweep_limit = 3 if size == 2 else 8
            want = await self.reference(gram, size=size)
            result, holds = await self.hold_and_resume(gram, lambda sweeps: sweeps == sweep - 1, size=size,
                                                       other=self.ensemble(size))
            assert holds == 1
            self.same_outcome(await self.read_outcome(size, result), want, f"N = {size} resumed")


@pyuvm.test()
class KillWhileHeldOrRestoring(HoldTest):
    """a kill in the held state and one in the restore each end the job, and the next job is clean"""

    expected_cycles = {16: 18_500}
    seed = 35

    async def scenario(self):
        size = self.size
        gram = self.ensemble(size)
        g_re, g_im, _ = gram
        want = await self.reference(gram)

        await self.bench.start()
        await self.bench.load_gram(g_re, g_im, size)
        result = await self.bench.job(size, hold=lambda sweeps: sweeps == 0, on_hold="kill", beats_before=2)
        assert result["kind"] == "stopped" and len(result["holds"]) == 1
        await self.bench.load_gram(g_re, g_im, size)
        result = await self.bench.job(size)
        self.same_outcome(await self.read_outcome(size, result), want, "job after a kill in the held state")

        await self.bench.start()
        await self.bench.load_gram(g_re, g_im, size)
        result = await self.bench.job(size, hold=lambda sweeps: sweeps == 0)
        assert result["kind"] == "held"
        saved = (result["holds"][-1], result["image"])
        result = await self.bench.job(size, resume=saved, kill_in_restore=3)
        assert result["kind"] == "stopped" and result["restored"] == 3
        await self.bench.load_gram(g_re, g_im, size)
        result = await self.bench.job(size)
        self.same_outcome(await self.read_outcome(size, result), want, "job after a kill in the restore")

        # the saved image still resumes the job after both kills
        result = await self.bench.job(size, resume=saved)
        self.same_outcome(await self.read_outcome(size, result), want, "resumed after the kills")


@pyuvm.test()
class HoldAtLastSweep(HoldTest):
    """a hold request at the last sweep, by the limit or by the stop test, is ignored"""

    expected_cycles = {16: 12_500}
    seed = 36

    async def scenario(self):
        size = self.size
        gram = self.ensemble(size)
        g_re, g_im, _ = gram
        for limit in (1, 8):
            want = await self.reference(gram, sweep_limit=limit)
            await self.bench.start()
            await self.bench.load_gram(g_re, g_im, size)
            result = await self.bench.job(size, sweep_limit=limit,
                                          hold=lambda sweeps: sweeps + 1 >= want["sweeps"])
            assert result["holds"] == [], f"held at the last sweep {result['holds']}"
            self.same_outcome(await self.read_outcome(size, result), want, f"limit {limit}")


@pyuvm.test()
class SaveRestoreCycles(HoldTest):
    """save read-out and restore cycles with ready and valid always high, against the figures of the timing
    section at zero memory latency: a save beat per cycle, and the restore within the larger of the stream and
    the block count plus 128 cycles"""

    expected_cycles = {16: 16_000}
    seed = 37

    async def scenario(self):
        for size in (8, 16, 32):
            gram = self.ensemble(size)
            g_re, g_im, _ = gram
            await self.bench.start()
            await self.bench.load_gram(g_re, g_im, size)
            held = await self.bench.job(size, sweep_limit=2, tolerance=0, hold=lambda sweeps: sweeps == 0)
            assert held["kind"] == "held"
            state = held["holds"][-1]
            beats = jacobi_ref.save_bytes(size) // 64
            blocks = len(jacobi_ref.image_blocks(size))
            save = held["save_cycles"][-1]
            resumed = await self.bench.job(size, sweep_limit=2, tolerance=0, resume=(state, held["image"]))
            assert resumed["kind"] == "done" and resumed["sweeps"] == 2
            outcome = await self.read_outcome(size, resumed)
            self.env.scoreboard.decomposition(gram[2], outcome["diag"], outcome["vectors"], resumed["sweeps"],
                                              from_fp32(resumed["offdiag"]))
            restore = resumed["first_step"]
            lanes = int(self.dut.rot_lanes.value)
            self.dut._log.info("N = %d, %d lanes: %d block beats of %d, save %d cycles from the hold, restore %d "
                               "cycles to the last beat and %d to the first step", size, lanes, len(held["image"]),
                               beats, save, resumed["restore_cycles"], restore)
            record("save_restore", size, dict(lanes=lanes, save=save, restore_stream=resumed["restore_cycles"],
                                              restore_first_step=restore))
            assert save <= beats + 64, f"save of {save} cycles above {beats + 64}"
            assert restore <= max(beats, blocks) + 128, f"restore of {restore} cycles above {max(beats, blocks) + 128}"
            half = (size + 1) // 2
            assert resumed["restore_cycles"] >= half * half, "the restore took more than one block of V per cycle"
