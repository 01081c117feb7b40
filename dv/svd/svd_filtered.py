import numpy as np
from pyuvm import uvm_component

from svd_env import ContextSetup, ImageSink, SvdEnv
from ysr_model import memory
from ysr_model import svd as svd_model

DATA_BITS = 512
PHASE_LSB_LIMIT = 2
PHASE_RMS_LIMIT = np.pi / 256
POWER_RANGE_DB = 20.0
PACE_BEATS = 16
PACE_CYCLES = 128


class FilteredSetup(ContextSetup):
    def __init__(self, ctx, ensemble=True, velocity=True, shift=0, **fields):
        super().__init__(ctx, ensemble=ensemble, velocity=velocity, shift=shift, **fields)

    @property
    def selected(self):
        return self.hi - self.lo


class VelocityImageSink(ImageSink):
    # image beats carry a velocity flag; power and velocity keep their own walk order
    def sample(self, cycle):
        if int(self.dut.image_start_valid.value):
            ctx = int(self.dut.image_start_ctx.value)
            assert ctx not in self.open, "image started while another of the context is open"
            self.open[ctx] = dict(ctx=ctx, frame=int(self.dut.image_start_frame.value),
                                  velocity_flag=int(self.dut.image_start_velocity.value), beats=[], kinds=[],
                                  start=cycle)
            self.starts.append((ctx, self.open[ctx]["frame"]))
        beat = None
        if int(self.dut.image_valid.value) and self.ready:
            value = int(self.dut.image_beat.value)
            beat = dict(last=value & 1, velocity=(value >> 1) & 1, record=(value >> 2) & 1,
                        data=(value >> 3) & ((1 << DATA_BITS) - 1), ctx=value >> (DATA_BITS + 3))
        if int(self.dut.image_abort_valid.value):
            ctx = int(self.dut.image_abort_ctx.value)
            assert beat is None or beat["ctx"] != ctx, "image beat in the cycle of its abort"
            self.aborted.append(self.open.pop(ctx, dict(ctx=ctx)))
        if beat is None:
            return
        assert beat["ctx"] in self.open, f"image beat of context {beat['ctx']} without a start"
        image = self.open[beat["ctx"]]
        image["beats"].append(beat["data"])
        image["kinds"].append(beat["velocity"])
        if beat["last"]:
            self.close(image, cycle)
            self.images.append(self.open.pop(beat["ctx"]))

    @staticmethod
    def close(image, cycle):
        powers = [data for data, kind in zip(image["beats"], image["kinds"]) if not kind]
        velocities = [data for data, kind in zip(image["beats"], image["kinds"]) if kind]
        words = [(data >> (32 * k)) & 0xFFFFFFFF for data in powers for k in range(16)]
        image["power"] = np.array(words, dtype=np.uint32).view(np.float32)
        codes = [(data >> (16 * k)) & 0xFFFF for data in velocities for k in range(32)]
        image["codes"] = (np.array(codes, dtype=np.int64) ^ 0x8000) - 0x8000
        image["velocity_beats"] = len(velocities)
        runs = []
        for kind in image["kinds"]:
            if runs and runs[-1][0] == kind:
                runs[-1][1] += 1
            else:
                runs.append([kind, 1])
        image["runs"] = runs
        image["end"] = cycle


class FilteredSink(uvm_component):
    """Filtered stream: starts, beats, block ends, aborts; ready at a chosen rate."""

    def __init__(self, name, parent, dut, rng, ready_rate=0.8):
        super().__init__(name, parent)
        self.dut = dut
        self.rng = rng
        self.ready_rate = ready_rate
        self.ready = 0
        self.open = {}
        self.ensembles = []
        self.aborted = []
        self.starts = []
        self.errors = []

    def drive(self, cycle):
        self.ready = int(self.rng.random() < self.ready_rate)
        self.dut.filt_ready.value = self.ready

    def sample(self, cycle):
        if int(self.dut.filt_start_valid.value):
            ctx = int(self.dut.filt_start_ctx.value)
            if ctx in self.open:
                self.errors.append(f"filtered ensemble of context {ctx} started while another is open")
            self.open[ctx] = dict(ctx=ctx, frames=int(self.dut.filt_start_frames.value), beats=[], cycles=[],
                                  block_lasts=[], start=cycle, number=len([s for s in self.starts if s == ctx]))
            self.starts.append(ctx)
        beat = None
        if int(self.dut.filt_valid.value) and self.ready:
            value = int(self.dut.filt_beat.value)
            beat = dict(last=value & 1, block_last=(value >> 1) & 1,
                        data=(value >> 2) & ((1 << DATA_BITS) - 1), ctx=value >> (DATA_BITS + 2))
        if int(self.dut.filt_abort_valid.value):
            ctx = int(self.dut.filt_abort_ctx.value)
            if beat is not None and beat["ctx"] == ctx:
                self.errors.append(f"filtered beat of context {ctx} in the cycle of its abort")
            if ctx not in self.open:
                self.errors.append(f"filtered abort of context {ctx} with no ensemble open")
            else:
                ensemble = self.open.pop(ctx)
                ensemble["abort"] = cycle
                self.aborted.append(ensemble)
        if beat is None:
            return
        if beat["ctx"] not in self.open:
            self.errors.append(f"filtered beat of context {beat['ctx']} without a start at cycle {cycle}")
            return
        ensemble = self.open[beat["ctx"]]
        ensemble["beats"].append(beat["data"])
        ensemble["cycles"].append(cycle)
        ensemble["block_lasts"].append(beat["block_last"])
        if beat["last"]:
            ensemble["end"] = cycle
            self.ensembles.append(self.open.pop(beat["ctx"]))

    def beats_of(self, ctx):
        if ctx in self.open:
            return len(self.open[ctx]["beats"])
        return 0


def block_samples(beats, frames):
    # beats of one block to (64, N, 2): beat b of frame t holds pixels 16b to 16b+15
    block = np.zeros((memory.TILE_PIXELS, frames, 2), dtype=np.int64)
    for index, data in enumerate(beats):
        frame, part = divmod(index, 4)
        for k in range(16):
            word = (data >> (32 * k)) & 0xFFFFFFFF
            pixel = 16 * part + k
            block[pixel, frame, 0] = ((word & 0xFFFF) ^ 0x8000) - 0x8000
            block[pixel, frame, 1] = ((word >> 16) ^ 0x8000) - 0x8000
    return block


def ensemble_samples(ensemble, setup):
    # the written samples of a whole ensemble as (tiles x 64, N, 2)
    per_block = 4 * setup.frames
    blocks = [block_samples(ensemble["beats"][start:start + per_block], setup.frames)
              for start in range(0, len(ensemble["beats"]), per_block)]
    return np.concatenate(blocks) if blocks else np.zeros((0, setup.frames, 2), dtype=np.int64)


def clip_samples(values):
    # the float64 chain saturates each part to the 16-bit range
    return np.clip(values.real, -32768, 32767) + 1j * np.clip(values.imag, -32768, 32767)


class FilteredEnv(SvdEnv):
    def build_phase(self):
        super().build_phase()
        # sinks of their own replace the environment's image and filtered sinks, which drive the same ready
        self.sink = VelocityImageSink("velocity_sink", self, self.dut, self.rng)
        self.filtered = FilteredSink("filtered_checker", self, self.dut, self.rng)
        self.models = [self.control, self.port, self.source, self.sink, self.filtered, self.gram, self.jobs]

    async def reset(self):
        await super().reset()
        assert int(self.dut.filt_valid.value) == 0, "filtered stream valid after reset"

    def idle_span(self):
        # never skip cycles while a stream is open, or its beats would be taken unseen
        if self.filtered.open or self.sink.open or int(self.dut.filt_valid.value):
            return 0
        return super().idle_span()

    def job_pairs(self, ctx):
        # the k-th filtered ensemble of a context belongs to its k-th image start
        starts = [frame for c, frame in self.sink.starts if c == ctx]
        ensembles = [e for e in self.filtered.ensembles if e["ctx"] == ctx]
        return [(starts[e["number"]] if e["number"] < len(starts) else None, e) for e in ensembles]


class FilteredChecks:
    """Checks of one job's filtered ensemble and velocity image against the model."""

    def __init__(self, env, setup):
        self.env = env
        self.setup = setup
        self.errors = []
        self.figures = {}

    def ensemble(self, first):
        return self.env.ensemble(self.setup.ctx, first, self.setup.frames)

    def check_stream(self, ensemble):
        setup = self.setup
        per_block = 4 * setup.frames
        name = f"context {setup.ctx} ensemble {ensemble['number']}"
        if ensemble["frames"] != setup.frames:
            self.errors.append(f"{name}: start carries N = {ensemble['frames']}, configured {setup.frames}")
        if len(ensemble["beats"]) != setup.tiles * per_block:
            self.errors.append(f"{name}: {len(ensemble['beats'])} beats, expected {setup.tiles * per_block}")
        expected_lasts = [int((index + 1) % per_block == 0) for index in range(len(ensemble["beats"]))]
        if ensemble["block_lasts"] != expected_lasts:
            self.errors.append(f"{name}: block_last not on the last beat of every block")

    def check_pace(self, ensemble):
        # with the stream always ready, sixteen beats span at least 128 cycles
        cycles = ensemble["cycles"]
        worst = min((cycles[i + PACE_BEATS] - cycles[i] for i in range(len(cycles) - PACE_BEATS)), default=None)
        self.figures["pace"] = worst
        if worst is not None and worst < PACE_CYCLES:
            self.errors.append(f"context {self.setup.ctx}: {PACE_BEATS} filtered beats within {worst} cycles")

    def samples(self, ensemble):
        written = ensemble_samples(ensemble, self.setup)
        pixels = self.setup.pixels
        if np.any(written[pixels:]):
            self.errors.append(f"context {self.setup.ctx}: filtered samples past P are not zero")
        return written[:pixels]

    def check_samples(self, written, frames, limit_db=-50.0):
        setup = self.setup
        reference = clip_samples(svd_model.filtered_reference(frames, setup.lo, setup.hi) * 2.0 ** setup.shift)
        measured = svd_model.complex_samples(written)
        if not np.any(reference):
            if np.any(written):
                self.errors.append(f"context {setup.ctx}: nonzero filtered samples of a zero reference")
            self.figures["nrmse"] = float("-inf")
            return float("-inf")
        error = svd_model.nrmse_db(measured.view(np.float64), reference.view(np.float64))
        self.figures["nrmse"] = error
        if limit_db is not None and error > limit_db:
            self.errors.append(f"context {setup.ctx}: filtered NRMSE {error:.1f} dB above {limit_db} dB")
        return error

    def check_velocity(self, image, written, frames, rms_limit=PHASE_RMS_LIMIT):
        setup = self.setup
        pixels = setup.pixels
        codes = image["codes"]
        expected_beats = 4 * -(-pixels // 128)
        if image["velocity_beats"] != expected_beats:
            self.errors.append(f"context {setup.ctx}: {image['velocity_beats']} velocity beats, expected "
                               f"{expected_beats}")
            return
        if any(count % 4 for _, count in image["runs"]):
            self.errors.append(f"context {setup.ctx}: power and velocity beats interleave inside four beats")
        if np.any(codes[pixels:]):
            self.errors.append(f"context {setup.ctx}: velocity padding not zero")
        codes = codes[:pixels]
        self.figures["codes"] = codes
        if written is not None:
            exact = svd_model.velocity_codes(written)
            distance = svd_model.code_distance(codes, exact)
            self.figures["phase_lsb"] = int(distance.max(initial=0))
            if distance.max(initial=0) > PHASE_LSB_LIMIT:
                worst = int(np.argmax(distance))
                r_re, r_im = svd_model.lag_one(written[worst:worst + 1])
                self.errors.append(f"context {setup.ctx} pixel {worst}: phase {codes[worst]}, exact R(1) "
                                   f"({int(r_re[0])}, {int(r_im[0])}) gives {exact[worst]}")
            r_re, r_im = svd_model.lag_one(written)
            zero = (r_re == 0) & (r_im == 0)
            if np.any(codes[zero]):
                self.errors.append(f"context {setup.ctx}: nonzero phase where R(1) is zero")
        float_samples = svd_model.filtered_samples_reference(frames, setup.lo, setup.hi, setup.shift)
        power = svd_model.filtered_power(svd_model.filtered_reference(frames, setup.lo, setup.hi))
        if power.max(initial=0.0) == 0.0:
            self.figures["phase_rms"] = 0.0
            return
        strong = power >= power.max() * 10 ** (-POWER_RANGE_DB / 10)
        reference = svd_model.lag_one_reference(svd_model.complex_samples(float_samples))
        error = svd_model.phase_error_radians(codes[strong], reference[strong])
        rms = float(np.sqrt(np.mean(error ** 2)))
        self.figures["phase_rms"] = rms
        if rms_limit is not None and rms > rms_limit:
            self.errors.append(f"context {setup.ctx}: phase {rms / np.pi * 256:.2f} x 2^-8 pi RMS against the "
                               f"float64 chain over {int(strong.sum())} pixels")

    def check_job(self, first, image, ensemble, limit_db=-50.0, rms_limit=PHASE_RMS_LIMIT, pace=False):
        frames = self.ensemble(first)
        written = None
        if ensemble is not None:
            self.check_stream(ensemble)
            if pace:
                self.check_pace(ensemble)
            written = self.samples(ensemble)
            self.check_samples(written, frames, limit_db)
        if image is not None and self.setup.velocity:
            if image.get("velocity_flag") != 1:
                self.errors.append(f"context {self.setup.ctx}: image start without the velocity flag")
            self.check_velocity(image, written, frames, rms_limit)
        elif image is not None and image["velocity_beats"]:
            self.errors.append(f"context {self.setup.ctx}: velocity beats with FILTER.VELOCITY clear")
        return self.figures
