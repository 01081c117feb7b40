import random
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
for path in (HERE, HERE.parent / "model"):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

import cocotb  # noqa: E402
import numpy as np  # noqa: E402
import pyuvm  # noqa: E402

from svd_base import NRMSE_LIMIT_DB, SvdTest, rank_one, record  # noqa: E402
from svd_env import ContextSetup  # noqa: E402
from svd_filtered import DATA_BITS, FilteredChecks, FilteredEnv, VelocityImageSink  # noqa: E402
from ysr_model import cutoff as cutoff_model  # noqa: E402
from ysr_model import memory  # noqa: E402

HOLD_CHANCE = 0.02
HOLD_CYCLES = (50, 300)
POWER, VELOCITY, RECORD = "power", "velocity", "record"


class HeldImageSink(VelocityImageSink):
    """Image stream with ready held low for 50 to 300 cycles at a time, every beat kept with its flags."""

    def __init__(self, name, parent, dut, rng):
        super().__init__(name, parent, dut, rng)
        self.hold = 0
        self.held_cycles = 0
        self.holds = 0
        self.errors = []

    def drive(self, cycle):
        if not self.hold and self.rng.random() < HOLD_CHANCE:
            self.hold = self.rng.randint(*HOLD_CYCLES)
            self.holds += 1
        self.ready = int(not self.hold)
        if self.hold:
            self.hold -= 1
            self.held_cycles += 1
        self.dut.image_ready.value = self.ready

    def sample(self, cycle):
        if int(self.dut.image_start_valid.value):
            ctx = int(self.dut.image_start_ctx.value)
            if ctx in self.open:
                self.errors.append(f"image of context {ctx} started while another is open")
            self.open[ctx] = dict(ctx=ctx, frame=int(self.dut.image_start_frame.value),
                                  velocity_flag=int(self.dut.image_start_velocity.value),
                                  record_flag=int(self.dut.image_start_record.value),
                                  record_length=int(self.dut.image_start_record_beats.value),
                                  stream=[], beats=[], kinds=[], start=cycle)
            self.starts.append((ctx, self.open[ctx]["frame"]))
        beat = None
        if int(self.dut.image_valid.value) and self.ready:
            value = int(self.dut.image_beat.value)
            kind = RECORD if (value >> 2) & 1 else VELOCITY if (value >> 1) & 1 else POWER
            beat = dict(kind=kind, last=value & 1, data=(value >> 3) & ((1 << DATA_BITS) - 1),
                        ctx=value >> (DATA_BITS + 3))
        if int(self.dut.image_abort_valid.value):
            ctx = int(self.dut.image_abort_ctx.value)
            self.errors.append(f"image of context {ctx} aborted")
            self.aborted.append(self.open.pop(ctx, dict(ctx=ctx)))
        if beat is None:
            return
        if beat["ctx"] not in self.open:
            self.errors.append(f"{beat['kind']} beat of context {beat['ctx']} after its image ended, cycle {cycle}")
            return
        image = self.open[beat["ctx"]]
        image["stream"].append((beat["kind"], beat["last"], beat["data"]))
        if beat["kind"] != RECORD:
            image["beats"].append(beat["data"])
            image["kinds"].append(int(beat["kind"] == VELOCITY))
        if beat["last"]:
            self.close(image, cycle)
            self.images.append(self.open.pop(beat["ctx"]))


class HeldEnv(FilteredEnv):
    def build_phase(self):
        super().build_phase()
        # a generator of its own, so that the holds do not move the other models' draws
        self.sink = HeldImageSink("held_sink", self, self.dut, random.Random(self.seed + 3))
        self.models = [self.control, self.port, self.source, self.sink, self.filtered, self.gram, self.jobs]


def expected_kinds(setup, with_record):
    # power beats four per tile, velocity beats four per two tiles, then the record
    counts = {POWER: memory.frame_bytes(setup.pixels) // memory.BEAT_BYTES,
              VELOCITY: memory.velocity_bytes(setup.pixels) // memory.BEAT_BYTES if setup.velocity else 0,
              RECORD: cutoff_model.record_beats(setup.frames) if with_record else 0}
    return counts


class HeldStreamTest(SvdTest):
    """Jobs whose image stream is held for long spans, every beat checked against the image format."""

    shapes = ()

    def build_phase(self):
        self.dut = cocotb.top
        self.env = HeldEnv("env", self, self.dut, self.seed)
        self.np_rng = np.random.default_rng(self.seed)

    def check_stream(self, image, setup, errors):
        name = f"context {image['ctx']} frame {image['frame']}"
        stream = image["stream"]
        with_record = bool(setup.adapt)
        counts = expected_kinds(setup, with_record)
        kinds = [kind for kind, _, _ in stream]
        if image["record_flag"] != int(with_record) or image["velocity_flag"] != int(setup.velocity):
            errors.append(f"{name}: start announces record {image['record_flag']}, velocity {image['velocity_flag']}")
        for kind, count in counts.items():
            if kinds.count(kind) != count:
                errors.append(f"{name}: {kinds.count(kind)} {kind} beats, the image format gives {count}")
        lasts = [index for index, (_, last, _) in enumerate(stream) if last]
        if lasts != [len(stream) - 1]:
            errors.append(f"{name}: last on beats {lasts} of {len(stream)}")
        if with_record and RECORD in kinds:
            first = kinds.index(RECORD)
            if any(kind != RECORD for kind in kinds[first:]):
                errors.append(f"{name}: image beat after the first record beat")
            if image["record_length"] != counts[RECORD]:
                errors.append(f"{name}: record announced as {image['record_length']} beats")
        for start in range(0, len(kinds), 4):
            if len(set(kinds[start:start + 4])) != 1:
                errors.append(f"{name}: beats {start} to {start + 3} mix {kinds[start:start + 4]}")

    def check_tiles(self, image, setup, errors):
        # power beat b of the image holds pixels 16b to 16b + 15, tile b // 4
        name = f"context {image['ctx']} frame {image['frame']}"
        if image["power_beats"] != memory.frame_bytes(setup.pixels) // memory.BEAT_BYTES:
            return None
        error, reference, measured = self.env.image_error(image, setup)
        scale = np.linalg.norm(reference)
        worst = -np.inf
        for tile in range(setup.tiles):
            span = slice(memory.TILE_PIXELS * tile, memory.TILE_PIXELS * (tile + 1))
            # against the whole image's reference, so a quiet tile is not held to a tighter bound
            tile_error = 20.0 * np.log10(np.linalg.norm(measured[span] - reference[span]) / scale + 1e-300)
            worst = max(worst, tile_error)
            if tile_error > NRMSE_LIMIT_DB:
                errors.append(f"{name}: tile {tile} at {tile_error:.1f} dB, not the model's tile {tile}")
        if error > NRMSE_LIMIT_DB:
            errors.append(f"{name}: image NRMSE {error:.1f} dB")
        return worst

    async def run_shapes(self, adapt=None, velocity=False, jobs=2, expected=0):
        setups = {}
        for ctx, (frames, cols, rows) in enumerate(self.shapes):
            setup = ContextSetup(ctx, frames=frames, hop=frames, lo=1, hi=frames, cols=cols, rows=rows, ring=16,
                                 sweeps=15, adapt=adapt, ensemble=velocity, velocity=velocity, shift=6)
            setups[ctx] = setup
            await self.start_context(setup, rank_one(self.np_rng, setup), limit=jobs * frames)
        total = jobs * len(setups)
        await self.env.run_until(lambda: len(self.env.sink.images) + len(self.env.sink.errors) >= total
                                 and not self.env.sink.open, expected, "held image stream")
        sink = self.env.sink
        errors = list(sink.errors)
        for image in sink.images:
            setup = setups[image["ctx"]]
            image["power_beats"] = sum(kind == POWER for kind, _, _ in image["stream"])
            self.check_stream(image, setup, errors)
            at_cutoffs = setup
            if adapt:
                beats = [data for kind, _, data in image["stream"] if kind == RECORD]
                found = cutoff_model.parse_record(cutoff_model.beats_to_record(beats))
                problems = cutoff_model.check_record(found, setup.lo, setup.hi, cutoff_model.Adapt(**adapt))
                errors.extend(f"context {image['ctx']} frame {image['frame']}: {text}" for text in problems)
                at_cutoffs = ContextSetup(setup.ctx, frames=setup.frames, hop=setup.hop, lo=found.lo, hi=found.hi,
                                          cols=setup.cols, rows=setup.rows)
            worst = self.check_tiles(image, at_cutoffs, errors)
            if velocity:
                self.check_velocity(image, setup, errors)
            if worst is not None:
                record(self.name_of_run, f"context {image['ctx']} frame {image['frame']}: {len(image['stream'])} "
                       f"beats, worst tile {worst:.1f} dB")
        images = len(sink.images)
        assert images == total or errors, f"{images} images of {total}"
        assert sink.holds > 0, "the image stream was never held"
        assert not errors, "; ".join(errors[:8])
        record(self.name_of_run, f"{images} images, {sink.holds} holds, ready low {sink.held_cycles} cycles")

    def check_velocity(self, image, setup, errors):
        pairs = [(first, ensemble) for first, ensemble in self.env.job_pairs(setup.ctx)
                 if first == image["frame"]]
        if not pairs:
            errors.append(f"context {setup.ctx} frame {image['frame']}: no filtered ensemble")
            return
        checks = FilteredChecks(self.env, setup)
        first, ensemble = pairs[0]
        frames = checks.ensemble(first)
        checks.check_stream(ensemble)
        written = checks.samples(ensemble)
        if image["velocity_flag"] != 1:
            checks.errors.append(f"context {setup.ctx}: image start without the velocity flag")
        checks.check_velocity(image, written, frames, rms_limit=None)
        errors.extend(checks.errors)


@pyuvm.test()
class HeldFixedTest(HeldStreamTest):
    """Fixed cutoffs, LO 1 and HI N for N = 3 to 5, 16x16 and 16x32 grids."""

    name_of_run = "svd_held_fixed"
    shapes = ((3, 16, 16), (4, 16, 32), (5, 16, 16), (5, 16, 32))

    async def scenario(self):
        await self.run_shapes(expected=26_500)


@pyuvm.test()
class HeldRecordTest(HeldStreamTest):
    """Doppler and floor tests with LO_MAX 2, N = 4 on 16x16 and 16x32: the record follows the power beats."""

    name_of_run = "svd_held_record"
    shapes = ((4, 16, 16), (4, 16, 32))

    async def scenario(self):
        await self.run_shapes(adapt=dict(doppler=True, floor=True, lo_max=2), expected=11_600)


@pyuvm.test()
class HeldVelocityTest(HeldStreamTest):
    """The velocity image beside the power image, N = 3 and 4 on 16x32."""

    name_of_run = "svd_held_velocity"
    shapes = ((3, 16, 32), (4, 16, 32))

    async def scenario(self):
        await self.run_shapes(velocity=True, jobs=3, expected=25_100)
