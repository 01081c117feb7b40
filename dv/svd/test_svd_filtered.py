import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
for path in (HERE, HERE.parent / "model"):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

import cocotb  # noqa: E402
import numpy as np  # noqa: E402
import pyuvm  # noqa: E402

from svd_base import SvdTest, rank_one, record, repeated, zeros  # noqa: E402
from svd_filtered import FilteredChecks, FilteredEnv, FilteredSetup, clip_samples  # noqa: E402
from ysr_model import svd as svd_model  # noqa: E402

NRMSE_LIMIT_DB = -50.0
LOUD_SCALE = 24000.0
ORDINARY_SCALE = 12000.0


def prepared(frames):
    def generate(ctx):
        return list(frames)
    return generate


def loud_synthetic(rng_numpy, setup):
    # 50 dB clutter-to-blood with the clutter near the 16-bit range, as the filter shift assumes
    return list(svd_model.synthetic_ensemble(setup.pixels, setup.frames, rng_numpy, full_scale=LOUD_SCALE))


def ordinary_synthetic(rng_numpy, setup):
    # clutter at 3,000 RMS with blood 50 dB below
    return list(svd_model.synthetic_ensemble(setup.pixels, setup.frames, rng_numpy, full_scale=ORDINARY_SCALE))


def separated(rng_numpy, setup, amplitudes=(3000, 2500, 2000, 1500, 1000, 300, 250, 200)):
    # one component per Doppler bin k/N, with a gap between ranks 4 and 5 that the eigensolver resolves
    time = np.arange(setup.frames)
    total = np.zeros((setup.pixels, setup.frames), dtype=np.complex128)
    for k, amplitude in enumerate(amplitudes[:setup.frames]):
        spatial = rng_numpy.standard_normal(setup.pixels) + 1j * rng_numpy.standard_normal(setup.pixels)
        total += amplitude * spatial[:, None] * np.exp(2j * np.pi * k * time / setup.frames)[None, :]
    total += 0.5 * (rng_numpy.standard_normal(total.shape) + 1j * rng_numpy.standard_normal(total.shape))
    return [np.stack([np.round(total[:, t].real), np.round(total[:, t].imag)], axis=-1).astype(np.int64)
            for t in range(setup.frames)]


def phase_step_frames(rng_numpy, setup, step):
    # static rank-one clutter, blood on half the pixels turning by a known phase per frame
    clutter = 9000.0 * (rng_numpy.standard_normal(setup.pixels) + 1j * rng_numpy.standard_normal(setup.pixels))
    blood = np.where(rng_numpy.random(setup.pixels) < 0.5, 60.0, 0.0)
    frames = []
    for t in range(setup.frames):
        value = clutter + blood * np.exp(1j * step * t)
        value += 0.5 * (rng_numpy.standard_normal(setup.pixels) + 1j * rng_numpy.standard_normal(setup.pixels))
        frames.append(np.stack([np.round(value.real), np.round(value.imag)], axis=-1).astype(np.int64))
    return frames, blood > 0


def conjugate_frames(setup, amplitude):
    # one pixel S = (a, -ia), the other pixels zero
    first = np.zeros((setup.pixels, 2), dtype=np.int64)
    second = np.zeros((setup.pixels, 2), dtype=np.int64)
    first[0] = (amplitude, 0)
    second[0] = (0, -amplitude)
    return [first, second]


def level_shift(frames, setup):
    return svd_model.blood_level_shift(np.stack(frames), setup.lo, setup.hi)


class FilteredTest(SvdTest):
    def build_phase(self):
        self.dut = cocotb.top
        self.env = FilteredEnv("env", self, self.dut, self.seed)
        self.np_rng = np.random.default_rng(self.seed)
        self.errors = []

    def pairs(self, ctx):
        images = [image for image in self.env.sink.images if image["ctx"] == ctx]
        by_frame = {image["frame"]: image for image in images}
        setup = self.setups[ctx]
        result = []
        if setup.ensemble:
            for frame, ensemble in self.env.job_pairs(ctx):
                result.append((frame, by_frame.get(frame), ensemble))
        else:
            result = [(image["frame"], image, None) for image in images]
        return result

    def jobs_done(self, ctx, count=1):
        setup = self.setups[ctx]
        done = [pair for pair in self.pairs(ctx) if pair[1] is not None]
        if setup.ensemble:
            done = [pair for pair in done if pair[2] is not None]
        return len(done) >= count

    def check_jobs(self, ctx, **options):
        setup = self.setups[ctx]
        figures = []
        for frame, image, ensemble in self.pairs(ctx):
            if image is None:
                self.errors.append(f"context {ctx}: filtered ensemble without its image")
                continue
            checks = FilteredChecks(self.env, setup)
            figures.append(checks.check_job(frame, image, ensemble, **options))
            self.errors.extend(checks.errors)
        if not figures:
            self.errors.append(f"context {ctx}: no job to check")
        return figures

    def finish(self):
        self.errors.extend(self.env.filtered.errors)
        for error in self.errors[:20]:
            record(type(self).__name__, f"failure: {error}")
        assert not self.errors, f"{len(self.errors)} check failures, first: {self.errors[0]}"

    async def start(self, setup, frames, **options):
        self.setups[setup.ctx] = setup
        await self.start_context(setup, prepared(frames), limit=options.pop("limit", setup.frames), **options)


def describe(figures):
    parts = []
    for name in ("nrmse", "phase_lsb", "phase_rms", "pace"):
        values = [f[name] for f in figures if f.get(name) is not None]
        if not values:
            continue
        if name == "nrmse":
            parts.append(f"NRMSE worst {max(values):.1f} dB")
        elif name == "phase_lsb":
            parts.append(f"phase against exact R(1) within {max(values)} LSB")
        elif name == "phase_rms":
            parts.append(f"phase RMS {max(values) / np.pi * 256:.3f} x 2^-8 pi")
        else:
            parts.append(f"16 beats in at least {min(values)} cycles")
    return ", ".join(parts)


@pyuvm.test()
class FilteredSyntheticTest(FilteredTest):
    """N = 8, 17 and 32 at 50 dB, with the clutter near the 16-bit range and at 3,000 RMS: samples within -50 dB of
    float64, R(1) exact, phase within limits, pace."""

    async def scenario(self):
        self.setups = {}
        self.env.filtered.ready_rate = 1.0
        shapes = {0: dict(frames=8, hop=8, lo=2, hi=8, cols=16, rows=16, ring=16),
                  1: dict(frames=17, hop=17, lo=2, hi=17, cols=16, rows=8, ring=34),
                  2: dict(frames=32, hop=32, lo=2, hi=32, cols=8, rows=16, ring=64)}
        levels = {ctx: ("loud", loud_synthetic) for ctx in shapes}
        for ctx in list(shapes):
            shapes[ctx + 3] = shapes[ctx]
            levels[ctx + 3] = ("ordinary", ordinary_synthetic)
        for ctx, shape in shapes.items():
            probe = FilteredSetup(ctx, sweeps=15, **shape)
            frames = levels[ctx][1](self.np_rng, probe)
            setup = FilteredSetup(ctx, sweeps=15, shift=level_shift(frames, probe), **shape)
            await self.start(setup, frames)
        await self.env.run_until(lambda: all(self.jobs_done(ctx) for ctx in shapes), 76_600, "filtered jobs")
        for ctx in shapes:
            figures = self.check_jobs(ctx, pace=True)
            setup = self.setups[ctx]
            name = f"svd_filtered_synthetic_n{setup.frames}"
            if levels[ctx][0] == "ordinary":
                name += "_ordinary"
            record(name, f"shift {setup.shift}, {describe(figures)}")
        self.finish()


@pyuvm.test()
class FilteredSmallGridTest(FilteredTest):
    """64-pixel grids at N = 8 and 32, clutter at 3,000 RMS and blood 50 dB below: every limit of the synthetic
    test, the phase against float64 among them."""

    async def scenario(self):
        self.setups = {}
        self.env.filtered.ready_rate = 1.0
        shapes = {0: dict(frames=8, hop=8, lo=2, hi=8, cols=8, rows=8, ring=16),
                  1: dict(frames=32, hop=32, lo=2, hi=32, cols=8, rows=8, ring=64)}
        for ctx, shape in shapes.items():
            probe = FilteredSetup(ctx, sweeps=15, **shape)
            frames = ordinary_synthetic(self.np_rng, probe)
            setup = FilteredSetup(ctx, sweeps=15, shift=level_shift(frames, probe), **shape)
            await self.start(setup, frames)
        await self.env.run_until(lambda: all(self.jobs_done(ctx) for ctx in shapes), 22_800, "small grid jobs")
        for ctx in shapes:
            figures = self.check_jobs(ctx, pace=True)
            setup = self.setups[ctx]
            record(f"svd_filtered_small_grid_n{setup.frames}", f"shift {setup.shift}, {describe(figures)}")
        self.finish()


@pyuvm.test()
class FilteredCornerTest(FilteredTest):
    """K = 1, K = N, rank one under the cutoff, zeros, repeated eigenvalues, a saturating shift, a phase step."""

    async def scenario(self):
        self.setups = {}
        common = dict(frames=8, hop=8, cols=8, rows=8, ring=16, sweeps=15)
        rng = self.np_rng

        single = FilteredSetup(0, lo=1, hi=2, **common)
        single_frames = rank_one(rng, single)(0)
        single.shift = level_shift(single_frames, single)
        every = FilteredSetup(1, lo=0, hi=8, **common)
        every_frames = loud_synthetic(rng, every)
        every.shift = level_shift(every_frames, every)
        clutter = FilteredSetup(2, lo=2, hi=8, **common)
        clutter_frames = rank_one(rng, clutter)(0)
        clutter.shift = level_shift(clutter_frames, clutter)
        empty = FilteredSetup(3, lo=1, hi=8, shift=8, **common)
        empty_frames = zeros(empty)(0)
        twins = FilteredSetup(4, lo=2, hi=8, **common)
        twins_frames = repeated(rng, twins)(0)
        twins.shift = level_shift(twins_frames, twins)
        loud = FilteredSetup(5, lo=2, hi=8, **common)
        loud_frames = loud_synthetic(rng, loud)
        loud.shift = min(15, level_shift(loud_frames, loud) + 4)
        # a step of 3/8 of a turn keeps the blood orthogonal to the static clutter over eight frames, so the
        # filter leaves its phase alone
        turning = FilteredSetup(6, lo=1, hi=8, **common)
        step = 0.75 * np.pi
        turning_frames, blood = phase_step_frames(rng, turning, step)
        turning.shift = level_shift(turning_frames, turning)

        cases = [(single, single_frames), (every, every_frames), (clutter, clutter_frames), (empty, empty_frames),
                 (twins, twins_frames), (loud, loud_frames), (turning, turning_frames)]
        for setup, frames in cases:
            await self.start(setup, frames)
        await self.env.run_until(lambda: all(self.jobs_done(setup.ctx) for setup, _ in cases), 28_400,
                                 "corner jobs")
        lines = []
        for setup, _ in cases:
            # the saturating case is held to its own rule below
            figures = self.check_jobs(setup.ctx, limit_db=None if setup is loud else NRMSE_LIMIT_DB)
            lines.append(f"context {setup.ctx} (lo {setup.lo}, hi {setup.hi}, shift {setup.shift}): "
                         f"{describe(figures)}")

        # the all-zero ensemble gives zero samples and phase 0 exactly
        for _, image, ensemble in self.pairs(empty.ctx):
            if ensemble is not None and any(ensemble["beats"]):
                self.errors.append("all-zero ensemble gave nonzero filtered samples")
            if image is not None and np.any(image["codes"]):
                self.errors.append("all-zero ensemble gave a nonzero phase")

        # parts well beyond the range are written at its limits, parts well inside it meet the target
        written = FilteredChecks(self.env, loud).samples(self.pairs(loud.ctx)[0][2])
        reference = svd_model.filtered_reference(np.stack(loud_frames), loud.lo, loud.hi) * 2.0 ** loud.shift
        parts = np.stack([reference.real, reference.imag], axis=-1)
        margin = 256
        beyond = np.abs(parts) > 32768 + margin
        inside = np.all(np.abs(parts) < 32767 - margin, axis=-1)
        limits = np.where(parts > 0, 32767, -32768)
        wrong = int(np.sum(written[beyond] != limits[beyond]))
        if not beyond.any():
            self.errors.append(f"shift {loud.shift} took no sample beyond the range")
        elif wrong:
            self.errors.append(f"{wrong} of {int(beyond.sum())} parts beyond the range not written at its limit")
        # the error of the parts inside the range, against the energy of the whole unsaturated reference
        difference = svd_model.complex_samples(written[inside]) - reference[inside]
        error = float(20.0 * np.log10(np.linalg.norm(difference) / np.linalg.norm(reference)))
        if error > NRMSE_LIMIT_DB:
            self.errors.append(f"shift {loud.shift}: samples inside the range at NRMSE {error:.1f} dB")
        lines.append(f"shift {loud.shift}: {int(beyond.sum())} parts beyond the range at its limits, "
                     f"{int(inside.sum())} samples inside it at {error:.1f} dB")

        # the phase step comes back on the blood pixels
        image = self.pairs(turning.ctx)[0][1]
        known = svd_model.phase_code(np.cos(step), np.sin(step))
        codes = image["codes"][:turning.pixels][blood]
        error = svd_model.code_distance(codes, known)
        rms = float(np.sqrt(np.mean(error.astype(np.float64) ** 2)))
        lines.append(f"phase step {int(known)} LSB per frame, blood pixels RMS {rms:.1f} LSB from it")
        if rms > 64:
            self.errors.append(f"phase step: RMS {rms:.1f} LSB from {int(known)} on the blood pixels")
        record("svd_filtered_corners", "; ".join(lines))
        self.finish()


@pyuvm.test()
class FilteredConjugateTest(FilteredTest):
    """One pixel, N = 2, S = (a, -ia), lo = 0, hi = 1: filtered samples S and R(1) = -i a^2, phase -16384."""

    async def scenario(self):
        self.setups = {}
        amplitude = 4096
        setup = FilteredSetup(3, frames=2, hop=2, lo=0, hi=1, cols=8, rows=8, ring=4, sweeps=15, shift=0)
        await self.start(setup, conjugate_frames(setup, amplitude))
        await self.env.run_until(lambda: self.jobs_done(3), 560, "conjugate job")
        _, image, ensemble = self.pairs(3)[0]
        checks = FilteredChecks(self.env, setup)
        written = checks.samples(ensemble)
        self.errors.extend(checks.errors)
        pixel = written[0]
        expected = np.array([[amplitude, 0], [0, -amplitude]])
        if np.max(np.abs(pixel - expected)) > 1:
            self.errors.append(f"pixel 0 written as {pixel.tolist()}, expected {expected.tolist()} within 1 LSB")
        if np.any(written[1:]):
            self.errors.append("zero pixels gave nonzero filtered samples")
        r_re, r_im = svd_model.lag_one(written[:1])
        code = int(image["codes"][0])
        if svd_model.code_distance(code, -16384) > 2:
            self.errors.append(f"phase {code}, expected -16384 within 2 LSB")
        if np.any(image["codes"][1:setup.pixels]):
            self.errors.append("zero pixels gave a nonzero phase")
        record("svd_filtered_conjugate", f"pixel 0 {pixel.tolist()}, R(1) ({int(r_re[0])}, {int(r_im[0])}), "
               f"phase {code}")
        self.finish()


@pyuvm.test()
class FilteredTimingTest(FilteredTest):
    """The same job with the extension off, ensemble only, velocity only and both: the power image is the same
    bit for bit and the extra cycles stay within the reconstruction bound."""

    async def scenario(self):
        self.setups = {}
        port = self.env.port
        port.ready_rate, port.latency, port.beat_rate = 1.0, (6, 6), 1.0
        self.env.sink.ready_rate = 1.0
        self.env.filtered.ready_rate = 1.0
        lines = []
        for shape, generator in ((dict(frames=8, hop=8, lo=5, hi=8, cols=16, rows=16, ring=16), separated),
                                 (dict(frames=32, hop=32, lo=2, hi=32, cols=16, rows=8, ring=64), loud_synthetic)):
            probe = FilteredSetup(0, sweeps=15, **shape)
            frames = generator(self.np_rng, probe)
            shift = level_shift(frames, probe)
            served = {}
            powers = {}
            for ctx, (ensemble, velocity) in enumerate(((False, False), (True, False), (False, True),
                                                        (True, True))):
                setup = FilteredSetup(ctx, ensemble=ensemble, velocity=velocity, shift=shift, sweeps=15, **shape)
                before = self.env.jobs.cycles[ctx]
                self.env.source.frames[ctx] = []
                await self.start(setup, frames)
                await self.env.run_until(lambda: self.jobs_done(ctx) and not (int(self.dut.busy.value) >> ctx) & 1,
                                         21_300, f"timing job of context {ctx}")
                served[ctx] = self.env.jobs.cycles[ctx] - before
                image = self.pairs(ctx)[-1][1]
                powers[ctx] = image["power"].view(np.uint32).copy()
                if ensemble or velocity:
                    self.check_jobs(ctx, pace=True)
                self.env.control.clear_run(ctx)
                self.env.source.stop(ctx)
                await self.env.run_until(lambda: not (int(self.dut.busy.value) >> ctx) & 1, 10, "stop")
                self.env.sink.images = [i for i in self.env.sink.images if i["ctx"] != ctx]
                self.env.filtered.ensembles = [e for e in self.env.filtered.ensembles if e["ctx"] != ctx]
            bound = svd_model.reconstruction_extra_cycles(probe.tiles, probe.frames, probe.hi - probe.lo)
            extra = {ctx: served[ctx] - served[0] for ctx in (1, 2, 3)}
            for ctx in (1, 2, 3):
                if not np.array_equal(powers[ctx], powers[0]):
                    differ = int(np.sum(powers[ctx] != powers[0]))
                    self.errors.append(f"N = {probe.frames}: power image of context {ctx} differs from the job "
                                       f"with the extension off in {differ} pixels")
                if extra[ctx] > bound:
                    self.errors.append(f"N = {probe.frames}, K = {probe.hi - probe.lo}: context {ctx} took "
                                       f"{extra[ctx]} cycles more than with the extension off, bound {bound}")
            lines.append(f"N = {probe.frames} K = {probe.hi - probe.lo} tiles {probe.tiles}: off {served[0]}, "
                         f"extra ensemble {extra[1]}, velocity {extra[2]}, both {extra[3]} (bound {bound})")
        record("svd_filtered_timing", "; ".join(lines))
        self.finish()


@pyuvm.test()
class FilteredAbortTest(FilteredTest):
    """Kill and run clear in projection and in reconstruction: both streams aborted, the next job clean."""

    async def scenario(self):
        self.setups = {}
        outcomes = []
        shape = dict(frames=8, hop=8, lo=2, hi=8, cols=16, rows=16, ring=16, sweeps=15)
        per_block = 4 * shape["frames"]
        filtered = self.env.filtered
        for ctx, action, where in ((2, "kill", "reconstruction"), (3, "clear", "reconstruction"),
                                   (4, "kill", "projection"), (5, "clear", "projection")):
            probe = FilteredSetup(ctx, **shape)
            frames = loud_synthetic(self.np_rng, probe)
            setup = FilteredSetup(ctx, shift=level_shift(frames, probe), **shape)
            await self.start(setup, frames)
            if where == "reconstruction":
                # a block under way on the stream
                await self.env.run_until(lambda: filtered.beats_of(ctx) % per_block not in (0,)
                                         and filtered.beats_of(ctx) < per_block * (setup.tiles - 1),
                                         3_870, "block under way")
            else:
                await self.env.run_until(lambda: ctx in filtered.open and filtered.beats_of(ctx) == 0, 3_690,
                                         "power Doppler phase started")
            sent = filtered.beats_of(ctx)
            if action == "clear":
                self.env.control.clear_run(ctx)
            else:
                self.env.control.kill(ctx)
            self.env.source.stop(ctx)
            await self.env.run_until(lambda: ctx not in filtered.open and ctx not in self.env.sink.open, 550,
                                     "streams aborted")
            if action == "kill":
                self.env.control.clear_run(ctx)
            await self.env.run_until(lambda: not (int(self.dut.busy.value) >> ctx) & 1 and
                                     self.env.source.held(ctx) == 0, 50, "context idle")
            aborted = [e for e in filtered.aborted if e["ctx"] == ctx]
            if len(aborted) != 1:
                self.errors.append(f"context {ctx} {action} in {where}: {len(aborted)} filtered aborts")
                continue
            beats = len(aborted[0]["beats"])
            started = any(c == ctx for c, _ in self.env.sink.starts)
            if started and not any(i.get("ctx") == ctx for i in self.env.sink.aborted):
                self.errors.append(f"context {ctx} {action} in {where}: no abort of the started image")
            if any(i["ctx"] == ctx for i in self.env.sink.images):
                self.errors.append(f"context {ctx} {action} in {where}: a complete image was sent")
            if any(e["ctx"] == ctx for e in filtered.ensembles):
                self.errors.append(f"context {ctx} {action} in {where}: a complete filtered ensemble was sent")
            if action == "clear":
                # the tile in use finishes with its block, and the next tile's block if its reconstruction had
                # begun while the stream still drained the earlier one
                first = -(-sent // per_block) * per_block
                if beats % per_block or not max(first, per_block) <= beats <= first + per_block:
                    self.errors.append(f"context {ctx} run clear in {where}: {beats} beats sent, {sent} at the "
                                       f"clear, blocks of {per_block}")
                written = FilteredChecks(self.env, setup).samples(dict(aborted[0], frames=setup.frames))
                reference = clip_samples(svd_model.filtered_reference(np.stack(frames), setup.lo, setup.hi)
                                         * 2.0 ** setup.shift)
                blocks = beats // per_block
                covered = min(setup.pixels, blocks * 64)
                if covered:
                    error = svd_model.nrmse_db(svd_model.complex_samples(written[:covered]).view(np.float64),
                                               reference[:covered].view(np.float64))
                    if error > NRMSE_LIMIT_DB:
                        self.errors.append(f"context {ctx}: blocks before the run clear at {error:.1f} dB")
            elif beats > sent + per_block:
                self.errors.append(f"context {ctx} kill in {where}: {beats} beats after {sent} at the kill")
            outcomes.append(f"{action} in {where}: {sent} beats at the event, {beats} sent")

        # a clean job follows
        probe = FilteredSetup(6, **shape)
        frames = loud_synthetic(self.np_rng, probe)
        after = FilteredSetup(6, shift=level_shift(frames, probe), **shape)
        await self.start(after, frames)
        await self.env.run_until(lambda: self.jobs_done(6), 5_870, "next job")
        figures = self.check_jobs(6)
        record("svd_filtered_abort", "; ".join(outcomes) + f"; next job {describe(figures)}")
        self.finish()
