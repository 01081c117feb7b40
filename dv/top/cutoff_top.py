import numpy as np
from cocotb.triggers import ClockCycles
from cocotb_coverage.coverage import CoverPoint

from filtered import FilteredMixin, rebuild_images
from regmap import REGMAP
from scene import ContextSetup, Scene, default_acq
from ysr_model import cutoff, memory, svd
from ysr_model.cutoff import Adapt

NRMSE_LIMIT_DB = -50.0
IRQ_RECORD_SKIPPED = REGMAP.field("IRQ_CAUSE", "RECORD_SKIPPED").mask
IRQ_RUN_REFUSED = REGMAP.field("IRQ_CAUSE", "RUN_REFUSED").mask
REFUSE_CUTOFF = REGMAP.field("REFUSE_CAUSE", "CUTOFF").mask
TILE_READ_CLASS = 3
IMAGE_CLASS = 4

ENABLES = ["off", "depth", "doppler", "depth_doppler", "floor", "depth_floor", "doppler_floor", "all"]
OUTCOMES = ["predicted", "consistent", "skipped", "refused", "aborted", "identical"]
ABORT_POINTS = ["kill_pass", "kill_scan", "clear_pass", "clear_scan", "reset_pass"]


def enable_name(adapt):
    names = [name for name, on in (("depth", adapt.depth), ("doppler", adapt.doppler), ("floor", adapt.floor)) if on]
    if not names:
        return "off"
    return "all" if len(names) == 3 else "_".join(names)


@CoverPoint("top.cutoff.enable", xf=lambda adapt: enable_name(adapt), bins=ENABLES)
def cover_cutoff_enable(adapt):
    pass


@CoverPoint("top.cutoff.outcome", xf=lambda outcome: outcome, bins=OUTCOMES)
def cover_cutoff_outcome(outcome):
    pass


@CoverPoint("top.cutoff.abort", xf=lambda point: point, bins=ABORT_POINTS)
def cover_cutoff_abort(point):
    pass


class CutoffScene(Scene):
    # clutter of a known rank: groups of static targets, each with its own slow envelope over the ensemble,
    # and blood tones of known rank and distinct Doppler shifts
    def __init__(self, seed, setup, clutter_rank=3, clutter_to_blood_db=50.0, blood_rank=4, noise=0.7,
                 clutter_amplitude=9000.0, clutter_spread_db=6.0, clutter_step=0.003):
        self.seed = seed
        self.setup = setup
        self.random_amplitude = 0
        self.noise = noise
        self.clutter_step = clutter_step
        cfg = setup.acq
        rng = np.random.default_rng([seed, setup.ctx, 11])
        x_span = (cfg.grid_x0, cfg.grid_x0 + (cfg.cols - 1) * cfg.grid_dx)
        z_span = (cfg.grid_z0, cfg.grid_z0 + (cfg.rows - 1) * cfg.grid_dz)
        self.clutter_groups = []
        for rank in range(clutter_rank):
            amplitude = clutter_amplitude * 10 ** (-clutter_spread_db * rank / 20)
            self.clutter_groups.append([(rng.uniform(*x_span), rng.uniform(*z_span), amplitude * rng.uniform(0.6, 1.0))
                                        for _ in range(3)])
        blood_amplitude = clutter_amplitude * 10 ** (-clutter_to_blood_db / 20)
        doppler = np.linspace(0.12, 0.42, blood_rank) * rng.choice([-1, 1], size=blood_rank) if blood_rank else []
        self.blood = [(rng.uniform(*x_span), rng.uniform(*z_span), blood_amplitude * 10 ** (-2.0 * k / 20),
                       float(doppler[k])) for k in range(blood_rank)]
        self.clutter_rf = []
        self.blood_rf = []
        for entry in cfg.angles:
            self.clutter_rf.append([self._echo(entry, group) for group in self.clutter_groups])
            self.blood_rf.append([self._echo(entry, [(x, z, a)]) for x, z, a, _ in self.blood])
        self.cache = {}

    def rf(self, group, angle):
        key = (group, angle)
        if key not in self.cache:
            frames = self.setup.frames
            rng = np.random.default_rng([self.seed, self.setup.ctx, group, angle, 3])
            position = group % frames
            total = np.zeros_like(self.clutter_rf[angle][0])
            for rank, echo in enumerate(self.clutter_rf[angle]):
                envelope = np.cos(np.pi * rank * (position + 0.5) / frames) * (np.sqrt(2.0) if rank else 1.0)
                total = total + echo * envelope
            total = total * np.exp(2j * np.pi * self.clutter_step * group)
            for echo, (_, _, _, doppler) in zip(self.blood_rf[angle], self.blood):
                total = total + echo * np.exp(2j * np.pi * doppler * group)
            total = total + self.noise * (rng.standard_normal(total.shape) + 1j * rng.standard_normal(total.shape))
            real = np.clip(np.round(total.real), -32768, 32767)
            imag = np.clip(np.round(total.imag), -32768, 32767)
            self.cache[key] = np.stack([real, imag], axis=-1).astype(np.int64)
            if len(self.cache) > 512:
                self.cache.pop(next(iter(self.cache)))
        return self.cache[key]


def scene_ensemble(scene, setup, job):
    return np.stack([scene.frame(group) for group in range(job * setup.hop, job * setup.hop + setup.frames)])


def cutoff_setup(ctx=0, frames=16, hop=None, lo=0, hi=None, adapt=None, cols=16, rows=16, channels=32,
                 velocity=False, image_buffers=4, spare=None, **options):
    hop = hop or frames
    hi = hi or frames
    acq = default_acq(channels=channels, cols=cols, rows=rows)
    setup = ContextSetup(ctx, acq=acq, frames=frames, hop=hop, lo=lo, hi=hi, ring_frames=2 * frames,
                         image_buffers=image_buffers, **options)
    setup.adapt = adapt or Adapt()
    room = cutoff.record_bytes(frames) + (memory.velocity_bytes(setup.pixels) if velocity else 0)
    rebuild_images(setup, room if spare is None else spare)
    return setup


class CutoffMixin(FilteredMixin):
    """Programs the adaptive cutoffs of top-level contexts and checks their records and images."""

    records = None

    def end_of_elaboration_phase(self):
        super().end_of_elaboration_phase()
        self.records = {}
        self.selections = []

    async def program_cutoff(self, setup):
        adapt_word, curve, levels = setup.adapt.registers()
        await self.host.write_context(setup.ctx, "CUTOFF_ADAPT", adapt_word)
        await self.host.write_context(setup.ctx, "CUTOFF_CURVE", curve)
        await self.host.write_context(setup.ctx, "CUTOFF_LEVELS", levels)
        cover_cutoff_enable(setup.adapt)

    def load_images(self, setup):
        for buffer in setup.images:
            self.memory.write_bytes(buffer.address, bytes(buffer.req_count))
            self.memory.forget(buffer.address, buffer.req_count)

    async def start_cutoff(self, setup, scene=None, run=True):
        self.add_context(setup, scene)
        self.load_images(setup)
        if getattr(setup, "filtered", None) is not None:
            self.load_filtered(setup)
        await self.host.program(setup)
        if getattr(setup, "filtered", None) is not None:
            await self.program_filter(setup)
        await self.program_cutoff(setup)
        if run:
            await self.host.run(setup.ctx)

    async def wait_counter(self, ctx, name, count, cycles=400_000, step=64):
        async def reached():
            return await self.host.read_context(ctx, name) >= count

        await self.wait_for(reached, f"context {ctx} {name} {count}", cycles, step)

    async def run_cutoff_jobs(self, setup, jobs, scene=None, settle=600):
        groups = setup.frames + (jobs - 1) * setup.hop
        self.board.stop_after[setup.ctx] = groups
        await self.start_cutoff(setup, scene)
        await self.wait_frames(setup, groups)
        await self.wait_counter(setup.ctx, "IMAGES_WRITTEN", jobs)
        await ClockCycles(self.dut.clk, settle)
        return self.check_frames(setup, required=groups)

    # observation

    def velocity_on(self, setup):
        return bool(getattr(setup, "filter_velocity", False))

    def read_record(self, setup, number):
        offset = cutoff.record_offset(setup.pixels, self.velocity_on(setup))
        data = self.memory.read_bytes(setup.images[number].address + offset, cutoff.record_bytes(setup.frames))
        return cutoff.parse_record(data)

    def image_words(self, setup, number):
        return self.memory.read_bytes(setup.images[number].address, setup.images[number].req_count)

    # checks

    def check_record(self, setup, number, ensemble, sweeps=None, offdiag=None):
        # layout, decision rerun, bounds, zero phases outside the candidates, eigenvalues against float64, and
        # phases against float64 where the specification bounds them
        record = self.read_record(setup, number)
        where = f"context {setup.ctx} image {number}"
        if record.frames != setup.frames:
            self.errors.append(f"{where}: record N = {record.frames}, expected {setup.frames}")
            return record
        for problem in cutoff.check_record(record, setup.lo, setup.hi, setup.adapt):
            self.errors.append(f"{where}: {problem}")
        values, vectors = cutoff.float64_curve(ensemble)
        sweeps = sweeps or setup.sweeps
        padded = setup.frames + setup.frames % 2
        norm = float(np.max(np.abs(values)))
        trace = float(np.sum(np.diag(svd.gram(ensemble)[0])))
        offdiag = offdiag if offdiag is not None else fp32_value(setup.tolerance) * trace
        bound = 8 * sweeps * padded * cutoff.UNIT_ROUNDOFF * norm + padded * offdiag
        seen = np.array([fp32_value(bits) for bits in record.eig_bits])
        worst = float(np.max(np.abs(seen - values)))
        if worst > bound:
            rank = int(np.argmax(np.abs(seen - values)))
            self.errors.append(f"{where}: record eigenvalue of rank {rank} is {seen[rank]:.6g}, float64 "
                               f"{values[rank]:.6g}, beyond the bound {bound:.3g}")
        bounds = cutoff.phase_bounds(values, vectors, setup.lo, setup.adapt.lo_max, sweeps, offdiag)
        reference = cutoff.float64_phases(vectors, setup.lo, setup.adapt.lo_max)
        checked = 0
        for rank, limit in bounds.items():
            if limit is None:
                continue
            checked += 1
            distance = int(cutoff.phase_distance(record.phases[rank], int(np.floor(reference[rank] + 0.5))))
            if distance > limit:
                self.errors.append(f"{where}: rank {rank} phase {record.phases[rank]}, float64 "
                                   f"{reference[rank]:.1f}, bound {limit:.1f} LSB")
        record.phases_checked = checked
        return record

    def power_image_nrmse(self, setup, number, ensemble, lo, hi):
        data = self.memory.read_bytes(setup.images[number].address, memory.image_bytes(setup.pixels))
        image = memory.unpack_image(data, setup.pixels)
        return svd.nrmse_db(image, svd.power_doppler_reference(ensemble, lo, hi))

    def check_power_image(self, setup, number, ensemble, lo, hi):
        error = self.power_image_nrmse(setup, number, ensemble, lo, hi)
        if error > NRMSE_LIMIT_DB:
            self.errors.append(f"context {setup.ctx} image {number}: NRMSE {error:.1f} dB at lo {lo}, hi {hi}")
        return error

    def check_image_in_domain(self, setup, number, ensemble, values, lo, hi):
        # the NRMSE limit holds inside the accuracy domain of the chosen cutoffs; outside it the figure is logged
        skipped = fp32_value(setup.threshold) * float(np.sum(values))
        domain = cutoff.accuracy_domain(values, lo, hi, skipped)
        if domain.inside:
            error = self.check_power_image(setup, number, ensemble, lo, hi)
        else:
            error = self.power_image_nrmse(setup, number, ensemble, lo, hi)
        self.selections.append((setup.ctx, number, lo, hi, domain, error))
        self.logger.info(f"context {setup.ctx} image {number}: lo {lo}, hi {hi}, NRMSE {error:.1f} dB, "
                         f"{'inside' if domain.inside else 'outside'} the accuracy domain: {domain.describe()}")

    def check_domain_edge(self):
        # at least one selection inside the domain and within a factor of two of its edge must meet the limit
        near = [entry for entry in self.selections if entry[4].inside and entry[4].margin <= 2.0]
        passing = [entry for entry in near if entry[5] <= NRMSE_LIMIT_DB]
        if not passing:
            self.errors.append(f"no selection within a factor of two of the accuracy domain's edge meets the NRMSE "
                               f"limit ({len(near)} near the edge)")
        outside = [entry for entry in self.selections if not entry[4].inside]
        self.logger.info(f"{len(self.selections)} selections, {len(outside)} outside the accuracy domain, "
                         f"{len(passing)} near its edge and within the limit")

    def check_status(self, setup, number, record_expected=True):
        outcome = cutoff.image_outcome(setup.images[number].req_count, setup.pixels, self.velocity_on(setup),
                                       setup.frames)
        if not record_expected:
            outcome = dict(memory.image_outcome(setup.images[number].req_count, setup.pixels,
                                                self.velocity_on(setup)))
        seen = self.memory.read_word(setup.image_program.buffer_address(number) + 12)
        if seen != outcome["status"]:
            self.errors.append(f"context {setup.ctx} image {number}: status {seen:#010x}, expected "
                               f"{outcome['status']:#010x}")
        return outcome

    def check_behind(self, setup, number, start):
        # nothing written from start to the end of the buffer
        size = setup.images[number].req_count
        data = self.memory.read_bytes(setup.images[number].address + start, size - start)
        if any(data):
            self.errors.append(f"context {setup.ctx} image {number}: bytes written behind offset {start}")

    def check_cutoff_jobs(self, setup, frames, jobs, domain=False):
        # every job's record, status and power image; returns the recorded (lo, hi) of each job. With domain the
        # NRMSE limit applies only inside the accuracy domain of the chosen cutoffs.
        chosen = []
        for number in range(jobs):
            ensemble = np.stack(frames[number * setup.hop:number * setup.hop + setup.frames])
            record = self.check_record(setup, number, ensemble)
            self.records[(setup.ctx, number)] = record
            self.check_status(setup, number)
            if record.frames == setup.frames:
                if domain:
                    values, _ = cutoff.float64_curve(ensemble)
                    self.check_image_in_domain(setup, number, ensemble, values, record.lo, record.hi)
                else:
                    self.check_power_image(setup, number, ensemble, record.lo, record.hi)
                chosen.append((record.lo, record.hi))
                end = cutoff.record_offset(setup.pixels, self.velocity_on(setup)) + cutoff.record_bytes(setup.frames)
                self.check_behind(setup, number, end)
            else:
                chosen.append(None)
        return chosen

    async def check_chosen(self, setup, expected):
        seen = await self.host.read_context(setup.ctx, "CUTOFF_CHOSEN")
        if seen != cutoff.chosen_register(*expected):
            self.errors.append(f"context {setup.ctx} CUTOFF_CHOSEN {seen:#010x}, expected lo, hi {expected}")

    def check_velocities(self, setup, frames, results, program):
        for result in results:
            number = result["job"]
            ensemble = np.stack(frames[number * setup.hop:number * setup.hop + setup.frames])
            written = None
            if len(result["placed"]) == memory.frame_bytes(setup.pixels) // memory.TILE_BYTES:
                written = self.job_samples(setup, result["placed"], program)
            if getattr(setup, "filter_velocity", False):
                self.check_velocity(setup, number, ensemble, written)

    def tile_reads(self, ctx, since=0):
        return [r for r in self.memory.requests_of(ctx) if not r.write and r.traffic_class == TILE_READ_CLASS
                and r.cycle >= since]

    def image_writes(self, ctx, since=0):
        return [r for r in self.memory.requests_of(ctx) if r.write and r.traffic_class == IMAGE_CLASS
                and r.cycle >= since]


def fp32_value(bits):
    return float(np.array([bits & 0xFFFFFFFF], dtype=np.uint32).view(np.float32)[0])


def predict_scene(scene, setup, job=0):
    return cutoff.predict(scene_ensemble(scene, setup, job), setup.lo, setup.hi, setup.adapt)


def adapt_for_scene(scene, setup, clutter_rank, lo_max, threshold=1600, floor=False, noise_margin=24, job=0):
    # depth halfway between the last clutter rank and the first blood rank of the float64 curve
    values, _ = cutoff.float64_curve(scene_ensemble(scene, setup, job))
    codes = cutoff.log2_code(cutoff.fp32_bits(values))
    depth = (int(codes[0] - codes[clutter_rank - 1]) + int(codes[0] - codes[clutter_rank])) // 2
    return Adapt(depth=True, doppler=True, floor=floor, lo_max=lo_max, clutter_depth=depth,
                 floor_depth=cutoff.FLOOR_DEPTH_MAX, noise_margin=noise_margin, doppler_threshold=threshold)
