import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
for path in (HERE, HERE.parent / "model"):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

import numpy as np  # noqa: E402
import pyuvm  # noqa: E402

from svd_base import (NRMSE_LIMIT_DB, SHARE_TOLERANCE, SvdTest, rank_one, record, repeated,  # noqa: E402,F401
                      synthetic, zeros)
from svd_env import ContextSetup  # noqa: E402
from ysr_model import svd as svd_model  # noqa: E402


@pyuvm.test()
class GramAndImageTest(SvdTest):
    """Gram exact and Hermitian, power Doppler within the NRMSE target at 50 dB clutter-to-blood ratio."""

    async def scenario(self):
        setups = {0: ContextSetup(0, frames=16, hop=8, lo=2, hi=16, cols=16, rows=8, ring=32, sweeps=15),
                  3: ContextSetup(3, frames=8, hop=4, lo=2, hi=8, cols=8, rows=16, ring=16, sweeps=15)}
        for setup in setups.values():
            await self.start_context(setup, synthetic(self.np_rng, setup), limit=setup.frames + 2 * setup.hop)
        await self.env.run_until(lambda: len(self.env.sink.images) >= 6, 37_500, "six images")
        self.check_grams(setups)
        worst = self.check_images(setups, "gram_and_image")
        record("svd_image_nrmse_50db", f"worst {worst:.1f} dB over {len(self.env.sink.images)} images "
               f"(target <= {NRMSE_LIMIT_DB} dB)")
        for ctx in setups:
            starts = [frame for c, frame in self.env.sink.starts if c == ctx]
            assert starts == [k * setups[ctx].hop for k in range(len(starts))], "ensembles out of order"
        # every completed job released exactly its hop
        for _, ctx, count in self.env.source.release_log:
            assert count == setups[ctx].hop


@pyuvm.test()
class CornerTest(SvdTest):
    """Rank-one clutter with the cutoff above the rank, all-zero ensembles, repeated eigenvalues."""

    async def scenario(self):
        setups = {1: ContextSetup(1, frames=8, hop=8, lo=2, hi=8, cols=8, rows=8, ring=16, sweeps=15),
                  2: ContextSetup(2, frames=8, hop=8, lo=1, hi=8, cols=8, rows=8, ring=16),
                  5: ContextSetup(5, frames=8, hop=8, lo=2, hi=8, cols=8, rows=16, ring=16, sweeps=15),
                  6: ContextSetup(6, frames=8, hop=8, lo=8, hi=8, cols=8, rows=8, ring=16)}
        await self.start_context(setups[1], rank_one(self.np_rng, setups[1]), limit=8)
        await self.start_context(setups[2], zeros(setups[2]), limit=8)
        await self.start_context(setups[5], repeated(self.np_rng, setups[5]), limit=8)
        await self.start_context(setups[6], synthetic(self.np_rng, setups[6]), limit=8)
        await self.env.run_until(lambda: len(self.env.sink.images) >= 4, 14_100, "corner images")
        self.check_grams(setups)
        for image in self.env.sink.images:
            if image["ctx"] == 6:
                assert np.all(image["power"] == 0.0), "an empty selection gave power"
        worst = self.check_images({c: s for c, s in setups.items()}, "corner")
        record("svd_corner_nrmse", f"worst {worst:.1f} dB (rank one above cutoff, zeros, repeated, empty)")


@pyuvm.test()
class KillTest(SvdTest):
    """Kill in mid-tile: stale returns of the old tag are dropped and the next job's results are unharmed."""

    async def scenario(self):
        victim = ContextSetup(2, frames=8, hop=4, lo=1, hi=8, cols=16, rows=16, ring=16, sweeps=15)
        other = ContextSetup(5, frames=8, hop=4, lo=2, hi=8, cols=8, rows=16, ring=16, sweeps=15)
        await self.start_context(victim, synthetic(self.np_rng, victim), limit=8)
        await self.env.run_until(lambda: len(self.env.port.accepted) >= 3 and self.env.port.outstanding() > 0,
                                 30, "victim tile reads")
        sched = self.dut.u_svd.u_sched
        assert int(sched.job_ctx.value) == 2 and int(sched.job_active.value) == 1
        old_tag = int(sched.job_tag.value)
        late = self.env.port.outstanding(2)
        assert late > 0
        self.env.port.delay(2, 600)
        self.env.control.kill(2)
        await self.start_context(other, synthetic(self.np_rng, other), limit=8)
        # the killed job's reads come back while the next job fills the same tile halves
        seen = {"stale": 0, "during": 0, "busy_checks": 0}

        def watch(cycle):
            if self.env.port.outstanding(2) > 0 and not self.env.control.pulses:
                assert (int(self.dut.busy.value) >> 2) & 1, "killed context idle with reads outstanding"
                seen["busy_checks"] += 1
            if int(self.dut.tile_rsp_valid.value):
                value = int(self.dut.tile_rsp.value)
                if value >> 523 == old_tag:
                    seen["stale"] += 1
                    if int(sched.job_active.value) and int(sched.job_ctx.value) == 5:
                        seen["during"] += 1
        self.env.watchers.append(watch)
        await self.env.run_until(lambda: len(self.env.sink.images) >= 1, 3_820, "next job")
        self.env.watchers.clear()
        assert seen["during"] > 0, "no stale return met the next job"
        assert seen["busy_checks"] > 0
        assert all(image["ctx"] == 5 for image in self.env.sink.images), "the killed job wrote an image"
        self.check_grams({2: victim, 5: other})
        worst = self.check_images({5: other}, "kill")
        self.env.control.clear_run(2)
        await self.env.run_until(lambda: (int(self.dut.busy.value) >> 2) & 1 == 0 and
                                 self.env.source.held(2) == 0, 10, "victim release")
        record("svd_kill_mid_tile", f"{seen['during']} stale beats during the next job dropped, next job NRMSE "
               f"{worst:.1f} dB, victim frames all released")


@pyuvm.test()
class RunClearTest(SvdTest):
    """Run cleared in mid-job: the job is abandoned at a tile boundary, held frames released, restart at 0."""

    async def scenario(self):
        target = ContextSetup(1, frames=8, hop=4, lo=1, hi=8, cols=16, rows=16, ring=16, sweeps=15)
        other = ContextSetup(6, frames=8, hop=4, lo=2, hi=8, cols=8, rows=8, ring=16, sweeps=15)
        await self.start_context(target, synthetic(self.np_rng, target), limit=12)
        await self.start_context(other, synthetic(self.np_rng, other), limit=12)
        sched = self.dut.u_svd.u_sched
        await self.env.run_until(lambda: int(sched.job_active.value) == 1 and int(sched.job_ctx.value) == 1 and
                                 int(sched.phase_q.value) == 2 and len(self.env.port.accepted) > 4,
                                 40, "target in Gram phase")
        self.env.control.clear_run(1)
        self.env.source.stop(1)
        await self.env.run_until(lambda: (int(self.dut.busy.value) >> 1) & 1 == 0, 150, "target idle")
        assert self.env.source.held(1) == 0, "frames still held after run clear"
        assert self.env.port.outstanding() == 0 or all(q["ctx"] != 1 for q in self.env.port.queue)
        assert not any(image["ctx"] == 1 for image in self.env.sink.images)
        # restart from ensemble 0 with new frames
        restart = ContextSetup(1, frames=8, hop=4, lo=1, hi=8, cols=8, rows=8, ring=16, sweeps=15)
        self.env.source.frames[1] = []
        await self.start_context(restart, synthetic(self.np_rng, restart), limit=8)
        await self.env.run_until(lambda: any(image["ctx"] == 1 for image in self.env.sink.images) and
                                 sum(1 for image in self.env.sink.images if image["ctx"] == 6) >= 2,
                                 12_000, "restart")
        first = [image for image in self.env.sink.images if image["ctx"] == 1][0]
        assert first["frame"] == 0
        worst = self.check_images({1: restart, 6: other}, "run_clear")
        record("svd_run_clear_mid_job", f"abandoned, released, restarted at frame 0; worst {worst:.1f} dB")


@pyuvm.test()
class RestartTest(SvdTest):
    """A context whose run is set again starts at the least virtual time and earns no credit while stopped."""

    async def scenario(self):
        first = ContextSetup(0, frames=8, hop=4, lo=1, hi=8, cols=8, rows=8, ring=16, weight=1, sweeps=2)
        second = ContextSetup(1, frames=8, hop=4, lo=1, hi=8, cols=8, rows=8, ring=16, weight=1, sweeps=2)
        await self.start_context(first, zeros(first))
        await self.start_context(second, zeros(second))
        await self.env.run_until(lambda: self.env.jobs.jobs[1] >= 3, 6_270, "both running")
        self.env.control.clear_run(1)
        self.env.source.stop(1)
        await self.env.run_until(lambda: (int(self.dut.busy.value) >> 1) & 1 == 0, 10, "second stopped")
        stopped_at = self.env.jobs.jobs[0]
        await self.env.run_until(lambda: self.env.jobs.jobs[0] >= stopped_at + 20, 24_900, "first alone")
        before = list(self.env.jobs.jobs)
        await self.start_context(second, zeros(second))
        await self.env.run_until(lambda: sum(self.env.jobs.jobs) - sum(before) >= 20, 25_000, "after restart")
        gained = [self.env.jobs.jobs[c] - before[c] for c in (0, 1)]
        record("svd_restart_share", f"20 jobs after the restart: first {gained[0]}, second {gained[1]}")
        assert abs(gained[0] - gained[1]) <= 2, f"restarted context took {gained[1]} of 20 jobs"


@pyuvm.test()
class ProjectionAbortTest(SvdTest):
    """Run clear and kill in the projection phase: the started image is aborted and the frames come back."""

    async def scenario(self):
        cleared = ContextSetup(3, frames=8, hop=4, lo=1, hi=8, cols=16, rows=16, ring=16, sweeps=15)
        killed = ContextSetup(4, frames=8, hop=4, lo=1, hi=8, cols=16, rows=16, ring=16, sweeps=15)
        sched = self.dut.u_svd.u_sched
        outcomes = []
        for setup, action in ((cleared, "clear"), (killed, "kill")):
            ctx = setup.ctx
            await self.start_context(setup, synthetic(self.np_rng, setup), limit=8)
            await self.env.run_until(lambda: ctx in self.env.sink.open and len(self.env.sink.open[ctx]["beats"]) >= 1,
                                     3_870, "image under way")
            assert int(sched.phase_q.value) == 5
            if action == "clear":
                self.env.control.clear_run(ctx)
            else:
                self.env.control.kill(ctx)
            self.env.source.stop(ctx)
            await self.env.run_until(lambda: ctx not in self.env.sink.open, 50, "image abort")
            if action == "kill":
                self.env.control.clear_run(ctx)
            await self.env.run_until(lambda: (int(self.dut.busy.value) >> ctx) & 1 == 0 and
                                     self.env.source.held(ctx) == 0, 40, "context idle")
            assert any(image.get("ctx") == ctx for image in self.env.sink.aborted), "no image abort"
            assert not any(image["ctx"] == ctx for image in self.env.sink.images), "a complete image was written"
            assert self.env.jobs.jobs[ctx] == 0
            outcomes.append(f"{action}: image aborted after "
                            f"{len([i for i in self.env.sink.aborted if i.get('ctx') == ctx][0]['beats'])} beats")
        record("svd_projection_abort", ", ".join(outcomes) + ", frames released")


@pyuvm.test()
class StaleReturnsTest(SvdTest):
    """Run cleared with the next tile's reads in flight: they return during another context's Gram phase and are
    dropped by tag, and the other context's Gram matrix and image are unharmed."""

    async def scenario(self):
        victim = ContextSetup(2, frames=16, hop=8, lo=1, hi=16, cols=16, rows=16, ring=32, sweeps=15)
        other = ContextSetup(5, frames=16, hop=8, lo=2, hi=16, cols=16, rows=16, ring=32, sweeps=15)
        sched = self.dut.u_svd.u_sched
        port = self.env.port
        await self.start_context(victim, synthetic(self.np_rng, victim), limit=16)

        def victim_ahead():
            if not (int(sched.job_active.value) and int(sched.job_ctx.value) == 2 and int(sched.phase_q.value) == 2):
                return False
            tiles = [item["tile"] for item in port.queues.get(2, [])]
            return bool(tiles) and max(tiles) >= 1 and tiles.count(max(tiles)) >= 4

        await self.env.run_until(victim_ahead, 60, "victim reading its second tile")
        old_tag = int(sched.job_tag.value)
        top = max(item["tile"] for item in port.queues[2])
        held = [item for item in port.queues[2] if item["tile"] == top]
        for item in held:
            item["due"] += 1_000_000
        await self.start_context(other, synthetic(self.np_rng, other), limit=16)
        self.env.control.clear_run(2)
        self.env.source.stop(2)

        def other_filling():
            return (int(sched.job_active.value) and int(sched.job_ctx.value) == 5 and int(sched.phase_q.value) == 2
                    and sum(1 for req in port.accepted if req["ctx"] == 5) >= other.frames + 2)

        await self.env.run_until(other_filling, 220, "other context in its Gram phase")
        for index, item in enumerate(held):
            item["due"] = self.env.cycle + 4 * index
        seen = {"during_gram": 0}

        def watch(cycle):
            if int(self.dut.tile_rsp_valid.value) and int(self.dut.tile_rsp.value) >> 523 == old_tag:
                if int(sched.job_ctx.value) == 5 and int(sched.phase_q.value) == 2:
                    seen["during_gram"] += 1
        self.env.watchers.append(watch)
        await self.env.run_until(lambda: port.outstanding(2) == 0, 140, "stale returns")
        self.env.watchers.clear()
        assert seen["during_gram"] > 0, "no stale return met the other context's Gram phase"
        await self.env.run_until(lambda: any(image["ctx"] == 5 for image in self.env.sink.images), 8_290,
                                 "other context's image")
        assert not any(image["ctx"] == 2 for image in self.env.sink.images), "the abandoned job wrote an image"
        self.check_grams({5: other})
        worst = self.check_images({5: other}, "stale_returns")
        await self.env.run_until(lambda: (int(self.dut.busy.value) >> 2) & 1 == 0 and self.env.source.held(2) == 0,
                                 10, "victim release")
        record("svd_stale_returns", f"{seen['during_gram']} stale beats during the other context's Gram phase "
               f"dropped, its Gram exact, NRMSE {worst:.1f} dB, victim frames released")


def fixed_entries(words, fraction_bits, low, high):
    # FP32 words to fixed point, rounded to nearest even and saturated, subnormals as zero
    values = np.array(words, dtype=np.uint32).view(np.float32).astype(np.float64)
    values[np.abs(values) < np.finfo(np.float32).tiny] = 0.0
    return np.clip(np.round(values * 2.0 ** fraction_bits), low, high).astype(np.int64)


def filtered_reference(frames, job, setup):
    # integer model of the reconstruction from the eigenvector words the job read
    size = setup.frames
    pixels = setup.tiles * 64
    real = np.zeros((pixels, size), dtype=object)
    imag = np.zeros((pixels, size), dtype=object)
    for t in range(size):
        real[:setup.pixels, t] = [int(v) for v in frames[t][:, 0]]
        imag[:setup.pixels, t] = [int(v) for v in frames[t][:, 1]]
    out_re = np.zeros((pixels, size), dtype=object)
    out_im = np.zeros((pixels, size), dtype=object)
    shift = setup.shift

    def kept(value):
        # the filter shift is taken where the projection becomes a coefficient
        return min(max((int(value) + (1 << (18 - shift))) >> (19 - shift), -(1 << 23)), (1 << 23) - 1)

    for col in job["columns"]:
        words = [job["vectors"][(t, col)] for t in range(size)]
        v24_re = fixed_entries([w & 0xFFFFFFFF for w in words], 22, -(1 << 23), (1 << 23) - 1)
        v24_im = fixed_entries([w >> 32 for w in words], 22, -(1 << 23), (1 << 23) - 1)
        v16_re = fixed_entries([w & 0xFFFFFFFF for w in words], 15, -32767, 32767)
        v16_im = fixed_entries([w >> 32 for w in words], 15, -32767, 32767)
        y_re = real @ np.array([int(v) for v in v24_re], dtype=object) - \
            imag @ np.array([int(v) for v in v24_im], dtype=object)
        y_im = real @ np.array([int(v) for v in v24_im], dtype=object) + \
            imag @ np.array([int(v) for v in v24_re], dtype=object)
        c_re = [kept(y) for y in y_re]
        c_im = [kept(y) for y in y_im]
        for t in range(size):
            # c * conj(v)
            out_re[:, t] += np.array([cr * int(v16_re[t]) + ci * int(v16_im[t]) for cr, ci in zip(c_re, c_im)],
                                     dtype=object)
            out_im[:, t] += np.array([ci * int(v16_re[t]) - cr * int(v16_im[t]) for cr, ci in zip(c_re, c_im)],
                                     dtype=object)

    def rounded(value):
        return min(max((int(value) + (1 << 17)) >> 18, -32768), 32767)

    result = np.zeros((pixels, size, 2), dtype=np.int64)
    for p in range(setup.pixels):
        for t in range(size):
            result[p, t] = (rounded(out_re[p, t]), rounded(out_im[p, t]))
    return result


def unpack_blocks(blocks, setup):
    pixels = setup.tiles * 64
    result = np.zeros((pixels, setup.frames, 2), dtype=np.int64)
    assert len(blocks) == setup.tiles, f"{len(blocks)} blocks for {setup.tiles} tiles"
    for tile, block in enumerate(blocks):
        assert len(block) == 4 * setup.frames
        for index, beat in enumerate(block):
            frame, group = divmod(index, 4)
            for k in range(16):
                word = (beat >> (32 * k)) & 0xFFFFFFFF
                re = word & 0xFFFF
                im = word >> 16
                result[64 * tile + 16 * group + k, frame] = (re - (re >> 15 << 16), im - (im >> 15 << 16))
    return result


def shared(generator):
    # the same frames for every context that asks
    cache = []

    def generate(ctx):
        if not cache:
            cache.extend(generator(ctx))
        return [frame.copy() for frame in cache]
    return generate


RECON_PASS = 128
RECON_SPARE = 64


def velocity_reference(samples, pixels):
    # lag-one phase of the rounded samples, pi at 2^15
    x = samples[:, :, 0].astype(np.int64) + 1j * samples[:, :, 1].astype(np.int64)
    lag = np.sum(x[:, 1:] * np.conj(x[:, :-1]), axis=1)
    phase = np.round(np.angle(lag) * 32768.0 / np.pi).astype(np.int64)
    phase[lag == 0] = 0
    phase[pixels:] = 0
    return (phase + 32768) % 65536 - 32768


@pyuvm.test()
class FilteredEnsembleTest(SvdTest):
    """Filtered ensemble bit-exact against an integer model, power image unchanged by the enable."""

    async def scenario(self):
        base = dict(frames=7, hop=7, lo=1, hi=7, cols=10, rows=10, ring=16, sweeps=15)
        setups = {2: ContextSetup(2, ensemble=True, shift=6, **base), 3: ContextSetup(3, **base),
                  4: ContextSetup(4, ensemble=True, velocity=True, shift=6, **base)}
        generator = shared(rank_one(self.np_rng, setups[2]))
        timing = dict(projection=[], starts=[], ends=[])
        gram = self.dut.u_svd.u_gram
        sched = self.dut.u_svd.u_sched

        def watch(cycle):
            if int(sched.job_ctx.value) != 2:
                return
            if int(gram.coef_req_valid.value):
                timing["projection"].append(cycle)
            if int(gram.recon_req_valid.value) and int(gram.recon_req_first.value):
                timing["starts"].append(cycle)
            if int(gram.tile_done.value) and int(sched.phase_q.value) == 5:
                timing["ends"].append(cycle)
        self.env.watchers.append(watch)
        for setup in setups.values():
            await self.start_context(setup, generator, limit=setup.frames)
        await self.env.run_until(lambda: len(self.env.sink.images) >= 3 and len(self.env.filtered.jobs) >= 2,
                                 13_200, "filtered ensemble")
        images = {image["ctx"]: image for image in self.env.sink.images}
        for ctx in (2, 4):
            assert np.array_equal(images[ctx]["power"].view(np.uint32), images[3]["power"].view(np.uint32)), \
                f"power image of context {ctx} changed by the filter enables"
        jobs = {job["ctx"]: job for job in self.env.filtered.jobs}
        assert jobs[2]["frames"] == 7 and not self.env.filtered.aborted
        assert jobs[4]["blocks"] == jobs[2]["blocks"], "filtered ensemble differs with the velocity image on"
        job = jobs[2]
        setup = setups[2]
        frames = self.env.ensemble(2, 0, setup.frames)
        vectors = [entry for entry in self.env.vectors.jobs if entry["ctx"] == 2][0]
        expected = filtered_reference(frames, vectors, setup)
        measured = unpack_blocks(job["blocks"], setup)
        mismatches = np.argwhere(np.any(measured != expected, axis=-1))
        assert len(mismatches) == 0, (f"{len(mismatches)} filtered samples differ, first at pixel, frame "
                                      f"{mismatches[0].tolist()}: {measured[tuple(mismatches[0])]} against "
                                      f"{expected[tuple(mismatches[0])]}")
        hi = min(setup.hi, setup.frames)
        _, basis = svd_model.eigen_decomposition(frames, "svd")
        matrix = svd_model.to_complex(frames)
        blood = matrix @ basis[:, setup.lo:hi] @ basis[:, setup.lo:hi].conj().T * 2.0 ** setup.shift
        sampled = measured[:setup.pixels, :, 0] + 1j * measured[:setup.pixels, :, 1]
        error = 20.0 * np.log10(np.linalg.norm(sampled - blood) / np.linalg.norm(blood))
        self.check_velocity(images[4], measured, setup)
        excess = self.check_timing(timing, setup, len(vectors["columns"]))
        record("svd_filtered_exact", f"{setup.pixels * setup.frames} samples equal to the integer model, "
               f"NRMSE {error:.1f} dB against float64 S V_b V_b^H")
        record("svd_recon_timing", f"tile reconstruction at most {excess:+d} cycles against ceil(N/2) max(K, 128) "
               f"(target <= +{RECON_SPARE})")

    def check_velocity(self, image, samples, setup):
        kinds = image["kinds"]
        runs = []
        for kind in kinds:
            if runs and runs[-1][0] == kind:
                runs[-1][1] += 1
            else:
                runs.append([kind, 1])
        assert all(count % 4 == 0 for _, count in runs), f"power and velocity beats mixed inside a group: {runs}"
        assert image["with_velocity"] == 1
        groups = (setup.tiles + 1) // 2
        assert len(image["velocity_beats"]) == 4 * groups, f"{len(image['velocity_beats'])} velocity beats"
        phases = []
        for beat in image["velocity_beats"]:
            phases.extend((beat >> (16 * k)) & 0xFFFF for k in range(32))
        measured = np.array(phases, dtype=np.int64)
        measured = (measured + 32768) % 65536 - 32768
        expected = np.zeros(len(measured), dtype=np.int64)
        expected[:setup.tiles * 64] = velocity_reference(samples, setup.pixels)
        distance = np.abs((measured - expected + 32768) % 65536 - 32768)
        assert np.all(distance[:setup.pixels] <= 2), f"phase off by {distance.max()} LSB"
        assert np.all(measured[setup.pixels:] == 0), "padding pixels carry a phase"
        record("svd_velocity", f"{setup.pixels} phases within {distance[:setup.pixels].max()} LSB of the lag-one "
               f"reference, {len(image['velocity_beats'])} velocity beats in groups of four")

    def check_timing(self, timing, setup, columns):
        # a tile's reconstruction counts from its last projection issue to its end
        passes = (setup.frames + 1) // 2
        length = max(columns, 8, RECON_PASS)
        assert len(timing["ends"]) == setup.tiles and len(timing["starts"]) == passes * setup.tiles
        excess = None
        for tile, end in enumerate(timing["ends"]):
            starts = timing["starts"][passes * tile:passes * (tile + 1)]
            begin = max(cycle for cycle in timing["projection"] if cycle < starts[0])
            assert all(later - earlier >= length for earlier, later in zip(starts, starts[1:])), \
                f"passes of tile {tile} closer than {length} cycles: {starts}"
            value = end - begin - passes * length
            excess = value if excess is None else max(excess, value)
        assert excess <= RECON_SPARE, f"a tile's reconstruction exceeds its passes by {excess} cycles"
        return excess


@pyuvm.test()
class FilteredAbortTest(SvdTest):
    """Run clear and kill while the filtered ensemble streams, then a complete filtered job of another context."""

    async def scenario(self):
        base = dict(frames=8, hop=8, lo=1, hi=8, cols=16, rows=8, ring=16, sweeps=15, shift=6)
        setups = {5: ContextSetup(5, ensemble=True, velocity=True, **base),
                  6: ContextSetup(6, ensemble=True, velocity=True, **base),
                  7: ContextSetup(7, ensemble=True, **base)}
        for setup in setups.values():
            await self.start_context(setup, synthetic(self.np_rng, setup), limit=setup.frames)
        stopped = {}
        filtered = self.env.filtered

        def watch(cycle):
            for ctx, action in ((5, self.env.control.clear_run), (6, self.env.control.kill)):
                job = filtered.open.get(ctx)
                if ctx not in stopped and job is not None and job["beats"]:
                    stopped[ctx] = cycle
                    action(ctx)
        self.env.watchers.append(watch)
        await self.env.run_until(lambda: any(job["ctx"] == 7 for job in filtered.jobs)
                                 and {5, 6} <= {job["ctx"] for job in filtered.aborted}
                                 and self.env.source.released.get(5, 0) == self.env.source.written[5],
                                 12_600, "filtered aborts")
        aborted = {job["ctx"]: job for job in filtered.aborted}
        images = {image["ctx"] for image in self.env.sink.aborted}
        assert {5, 6} <= images, "image not aborted with the filtered ensemble"
        assert not any(job["ctx"] in (5, 6) for job in filtered.jobs), "a stopped job completed its ensemble"
        job = [job for job in filtered.jobs if job["ctx"] == 7][0]
        assert len(job["blocks"]) == setups[7].tiles and job["frames"] == 8
        image = [image for image in self.env.sink.images if image["ctx"] == 7][0]
        error, _, _ = self.env.image_error(image, setups[7])
        assert error <= NRMSE_LIMIT_DB
        record("svd_filtered_abort", f"run clear after {len(aborted[5]['blocks'])} whole blocks, kill after "
               f"{len(aborted[6]['blocks'])}, both streams aborted, frames released, next filtered job complete, "
               f"NRMSE {error:.1f} dB")


# scheduler phases as the harness shows them
PHASE_GRAM = 2
PHASE_JACOBI = 3
PHASE_RANK = 4
PHASE_PROJECT = 5
PHASE_CUTOFF = 7
PHASE_NAMES = {PHASE_GRAM: "gram", PHASE_JACOBI: "jacobi", PHASE_RANK: "rank", PHASE_CUTOFF: "cutoff",
               PHASE_PROJECT: "projection"}
STOP_POINTS = ("gram", "jacobi", "rank", "pass", "scan", "projection", "reconstruction")
# cycles from a stop in the last cycle of a phase to the end of the job
STOP_LATENCY = 4


@pyuvm.test()
class PhaseEndStopTest(SvdTest):
    """Kill and run clear in the last cycle of every phase of a job with the adaptive cutoffs: the job stopped,
    no image or filtered ensemble completed after the stop, the frames released, and the next job of another
    context bit-identical to its solo run."""

    async def scenario(self):
        port, sink, filtered = self.env.port, self.env.sink, self.env.filtered
        # every model answers at once, so a job's phases take the same cycles in every run
        port.ready_rate, port.latency, port.beat_rate = 1.0, (6, 6), 1.0
        sink.ready_rate = filtered.ready_rate = 1.0
        sched = self.dut.u_svd.u_sched
        adapt = dict(depth=True, doppler=True, lo_max=3, clutter_depth=64, doppler_threshold=3000)
        shape = dict(frames=8, hop=8, lo=1, hi=8, cols=8, rows=8, ring=16, sweeps=2, adapt=adapt)
        # the pass takes ceil((LO_MAX - LO + 1) / 2) N + 35 cycles from the start of the cutoff phase
        pass_cycles = -(-(adapt["lo_max"] - shape["lo"] + 1) // 2) * shape["frames"] + 35
        doomed_frames = rank_one(self.np_rng, ContextSetup(0, **shape))(0)
        witness = ContextSetup(7, frames=8, hop=8, lo=1, hi=8, cols=8, rows=16, ring=16, sweeps=6)
        witness_frames = synthetic(self.np_rng, witness)(7)

        def fixed(frames):
            return lambda ctx: list(frames)

        # the stop point of every cycle, with the first cycle of the job's cutoff phase
        now = dict(name=None, ctx=None, cutoff_start=None)
        log = []

        def track(cycle):
            name = PHASE_NAMES.get(int(sched.phase_q.value)) if int(sched.job_active.value) else None
            if name == "cutoff":
                if now["cutoff_start"] is None:
                    now["cutoff_start"] = cycle
                name = "pass" if cycle - now["cutoff_start"] < pass_cycles else "scan"
            else:
                now["cutoff_start"] = None
            ctx = int(sched.job_ctx.value)
            if (name, ctx) != (now["name"], now["ctx"]):
                log.append((cycle, name, ctx))
            now.update(name=name, ctx=ctx)

        def spans(ctx):
            # first and last cycle of every stop point of the context's job in the log
            result = {}
            for index, (cycle, name, owner) in enumerate(log):
                if owner == ctx and name is not None and index + 1 < len(log):
                    result[name] = (cycle, log[index + 1][0] - 1)
            return result

        def count(items, ctx):
            return len([item for item in items if item.get("ctx") == ctx])

        async def run_job(setup, frames, expected, name, tracked=False):
            # the witness runs untracked, so that the testbench can pass over the cycles of its sweeps
            if tracked:
                self.env.watchers.append(track)
            ctx = setup.ctx
            images = count(sink.images, ctx)
            await self.start_context(setup, fixed(frames), limit=setup.frames)
            await self.env.run_until(lambda: count(sink.images, ctx) > images and ctx not in filtered.open,
                                     expected, name)
            self.env.control.clear_run(ctx)
            self.env.source.stop(ctx)
            await self.env.run_until(lambda: not (int(self.dut.busy.value) >> ctx) & 1 and
                                     self.env.source.held(ctx) == 0, 100, f"{name}: idle")
            if tracked:
                self.env.watchers.remove(track)
            return [image for image in sink.images if image["ctx"] == ctx][-1]

        # the witness alone, against the model, and the doomed job alone without and with the filtered
        # ensemble, for the cycles of its phases
        solo = await run_job(witness, witness_frames, 3_800, "witness alone")
        error, _, _ = self.env.image_error(dict(solo, frame=0), witness)
        assert error <= NRMSE_LIMIT_DB, f"witness image {error:.1f} dB"
        lengths = {}
        for ensemble in (False, True):
            log.clear()
            await run_job(ContextSetup(0, ensemble=ensemble, shift=4, **shape), doomed_frames, 2_450,
                          "doomed job alone", tracked=True)
            found = spans(0)
            points = ("reconstruction",) if ensemble else STOP_POINTS[:-1]
            for point in points:
                phase = "projection" if point == "reconstruction" else point
                assert phase in found, f"no {phase} in {log}"
                lengths[point] = (phase, found[phase][1] - found[phase][0])
        assert lengths["pass"][1] == pass_cycles - 1, f"pass of {lengths['pass'][1] + 1} cycles"
        self.dut._log.info(f"phase lengths of the doomed job, last cycle less first: {lengths}")

        outcomes = []
        problems = []
        outcomes_aborts = {}
        for point in STOP_POINTS:
            for action in ("kill", "clear"):
                ctx = 1 + len(outcomes) % 6
                phase, length = lengths[point]
                setup = ContextSetup(ctx, ensemble=point == "reconstruction", shift=4, **shape)
                where = f"{action} in the last cycle of the {point}"
                marks = {}

                def arm(cycle, ctx=ctx, phase=phase, length=length, action=action, marks=marks):
                    # the stop is asked for one cycle ahead, so that it is driven in the phase's last cycle
                    if "armed" in marks:
                        if cycle == marks["armed"] + 1:
                            marks["at"] = (cycle, now["name"])
                        elif cycle == marks["armed"] + 2:
                            marks["after"] = now["name"]
                        if "at" in marks and "end" not in marks and \
                                not (int(sched.job_active.value) and int(sched.job_ctx.value) == ctx):
                            marks["end"] = cycle
                        return
                    if now["ctx"] != ctx or now["name"] != phase:
                        return
                    marks.setdefault("start", cycle)
                    if cycle == marks["start"] + length - 1:
                        marks["armed"] = cycle
                        if action == "kill":
                            self.env.control.kill(ctx)
                        else:
                            self.env.control.clear_run(ctx)

                before = dict(images=count(sink.images, ctx), jobs=self.env.jobs.jobs[ctx],
                              starts=len([c for c, _ in sink.starts if c == ctx]),
                              results=len([r for r in self.env.jobs.results if r[0] == ctx]))
                self.env.watchers += [track, arm]
                await self.start_context(setup, fixed(doomed_frames), limit=setup.frames)
                await self.env.run_until(lambda: "end" in marks, 2_450, where)
                self.env.watchers.clear()
                self.env.source.stop(ctx)
                if action == "kill":
                    self.env.control.clear_run(ctx)
                await self.env.run_until(lambda: not (int(self.dut.busy.value) >> ctx) & 1 and
                                         self.env.source.held(ctx) == 0 and ctx not in sink.open and
                                         ctx not in filtered.open, 300, f"{where}: idle")
                self.env.control.dead &= ~(1 << ctx)
                self.env.control.last = None

                at_cycle, at_phase = marks["at"]
                found = []
                if at_phase != phase:
                    found.append(f"the stop came in the {at_phase}")
                completes = action == "clear" and point in ("projection", "reconstruction")
                if not completes:
                    if self.env.jobs.jobs[ctx] != before["jobs"]:
                        found.append("the job completed")
                    # a stream whose last beat was taken before the stop is not aborted
                    late = [item for item in sink.images if item["ctx"] == ctx and item["end"] >= at_cycle]
                    if late:
                        found.append(f"its image completed in cycle {late[0]['end']}, {late[0]['end'] - at_cycle} "
                                     f"after the stop")
                    late = [item for item in filtered.jobs if item["ctx"] == ctx and item["end"] >= at_cycle]
                    if late:
                        found.append(f"its filtered ensemble completed {late[0]['end'] - at_cycle} cycles after "
                                     f"the stop")
                if not self.env.source.released[ctx] == self.env.source.written[ctx] == setup.frames:
                    found.append(f"{self.env.source.released[ctx]} of {setup.frames} frames released")
                # before the projection nothing has been announced, so nothing is aborted
                starts = len([c for c, _ in sink.starts if c == ctx]) - before["starts"]
                if point not in ("scan", "projection", "reconstruction") and starts:
                    found.append("its image was announced after the stop")
                # a kill ends the job at once; a run clear follows the rule of the phase after the one ending
                # (section Kill and run clear): the pass ends the job after ranking, the first projection tile
                # after the selection, and after the projection the job has completed
                latest = STOP_LATENCY
                if action == "clear" and point == "rank":
                    latest = pass_cycles + STOP_LATENCY
                elif action == "clear" and point == "scan":
                    latest = lengths["projection"][1] + STOP_LATENCY
                if action == "clear" and point in ("projection", "reconstruction"):
                    if self.env.jobs.jobs[ctx] != before["jobs"] + 1:
                        found.append("the job did not complete after a run clear in its last cycle")
                elif marks["end"] - at_cycle > latest:
                    found.append(f"the job went on into the {marks['after']} and ended {marks['end'] - at_cycle} "
                                 f"cycles after the stop")
                results = len([r for r in self.env.jobs.results if r[0] == ctx]) - before["results"]
                if point == "gram" and results:
                    found.append("the eigensolver gave a result")
                problems += [f"{where}: {text}" for text in found]
                completed = count(sink.images, ctx) - before["images"]
                aborts = count(sink.aborted, ctx) - outcomes_aborts.get(ctx, 0)
                outcomes_aborts[ctx] = count(sink.aborted, ctx)

                image = await run_job(witness, witness_frames, 3_800, f"witness after the {where}")
                if not np.array_equal(image["power"].view(np.uint32), solo["power"].view(np.uint32)):
                    problems.append(f"witness image after the {where} differs from its solo run")
                outcomes.append(f"{where}: next cycle in {marks['after']}, job ended {marks['end'] - at_cycle} "
                                f"cycles after the stop, {results} results, {starts} image starts, {completed} "
                                f"completed, {aborts} aborted")
        record("svd_phase_end_stops", "; ".join(outcomes))
        assert not problems, "; ".join(problems)
