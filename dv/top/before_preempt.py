import bisect
import hashlib
import os
from dataclasses import dataclass, field
from pathlib import Path

from cocotb.triggers import ClockCycles

from cutoff_top import CutoffMixin
from filtered import loop_filtered, rebuild_images, with_filter
from scene import ContextSetup
from targets import looped, small_acq
from tb import TopTest
from ysr_model import cutoff, memory
from ysr_model.cutoff import Adapt

HERE = Path(__file__).resolve().parent
RECORD = HERE / "before_preempt.txt"
RECORD_VARIABLE = "YSR_BEFORE_PREEMPT_RECORD"
SETTLE_CYCLES = 3_000
SEED = 43

# images each context must have written before the run ends
IMAGES = {0: 6, 1: 16, 2: 10}


def scenario_setups():
    # three contexts of SVD weights 1, 2 and 4, with N = 16, 8 and 8 and grids of 64, 64 and 128 pixels; context 0
    # writes the cutoff record and context 1 its filtered ensemble and velocity image
    cutoffs = ContextSetup(0, small_acq(8, 8, 1, samples=48), frames=16, hop=8, lo=1, hi=16, ring_frames=32,
                           ring_buffers=16, frames_per_buffer=2, ring_block=8, image_buffers=8, image_block=4,
                           image_irq=False, sweeps=3, weight_svd=1)
    cutoffs.adapt = Adapt(depth=True, doppler=True, floor=True, lo_max=4, clutter_depth=100, floor_depth=320,
                          noise_margin=24, doppler_threshold=1600)
    rebuild_images(cutoffs, cutoff.record_bytes(cutoffs.frames))

    filtered = ContextSetup(1, small_acq(8, 8, 1, samples=48), frames=8, hop=4, lo=1, hi=8, ring_frames=16,
                            ring_buffers=8, frames_per_buffer=2, ring_block=8, image_buffers=8, image_block=4,
                            image_irq=False, sweeps=2, weight_svd=2)
    filtered.adapt = Adapt()
    with_filter(filtered, shift=4, buffers=8, buffer_blocks=1, block=4)
    loop_filtered(filtered)

    wide = ContextSetup(2, small_acq(16, 8, 1, samples=48), frames=8, hop=8, lo=2, hi=8, ring_frames=16,
                        ring_buffers=8, frames_per_buffer=2, ring_block=8, image_buffers=8, image_block=4,
                        image_irq=False, sweeps=2, weight_svd=4)
    wide.adapt = Adapt()

    setups = [cutoffs, filtered, wide]
    for setup in setups:
        setup.tolerance = 0
        looped(setup)
    return setups


# outputs in host memory

@dataclass
class Output:
    # one place the block writes again and again, such as a ring frame slot or a descriptor's status word
    kind: str
    ctx: int
    slot: int
    slots: int
    address: int
    length: int
    covered: int = 0
    opened: int = 0
    digests: list = field(default_factory=list)


def digest(data):
    return hashlib.sha256(bytes(data)).hexdigest()[:16]


def output_places(setup):
    places = []
    frames = setup.ring_buffers * setup.frames_per_buffer
    size = memory.frame_bytes(setup.pixels)
    for slot in range(frames):
        places.append(Output("frame", setup.ctx, slot, frames, setup.frame_address(slot), size))
    for slot in range(setup.ring_buffers):
        places.append(Output("ring_status", setup.ctx, slot, setup.ring_buffers,
                             setup.ring_program.buffer_address(slot) + 12, 4))
    for slot, buffer in enumerate(setup.images):
        places.append(Output("image", setup.ctx, slot, len(setup.images), buffer.address, buffer.req_count))
        places.append(Output("image_status", setup.ctx, slot, len(setup.images),
                             setup.image_program.buffer_address(slot) + 12, 4))
    for slot, buffer in enumerate(getattr(setup, "filtered", None) or []):
        places.append(Output("filtered", setup.ctx, slot, len(setup.filtered), buffer.address, buffer.req_count))
        places.append(Output("filtered_status", setup.ctx, slot, len(setup.filtered),
                             setup.filtered_program.buffer_address(slot) + 12, 4))
    return places


def bounds(setup, images):
    # the outputs that the first images of the context need, all written before its last counted image
    frames = (images - 1) * setup.hop + setup.frames
    limits = {"frame": frames, "ring_status": frames // setup.frames_per_buffer, "image": images,
              "image_status": images}
    if getattr(setup, "filtered", None):
        limits.update(filtered=images, filtered_status=images)
    return limits


class OutputWatch:
    """Follows every write of the block into the outputs of the scenario, one version per rewrite."""

    def __init__(self, memory_model, setups):
        self.memory = memory_model
        self.places = sorted((place for setup in setups for place in output_places(setup)),
                             key=lambda place: place.address)
        self.starts = [place.address for place in self.places]
        self.windows = {setup.ctx: (setup.base, setup.limit) for setup in setups}
        self.order = []
        self.strays = []

    def attach(self):
        inner = self.memory.ram.write_if._write

        async def write(address, data):
            self.note(address, len(data))
            await inner(address, data)

        self.memory.ram.write_if._write = write

    def find(self, address, length):
        index = bisect.bisect_right(self.starts, address) - 1
        if index < 0:
            return None
        place = self.places[index]
        if address + length <= place.address + place.length:
            return place
        return None

    def note(self, address, length):
        place = self.find(address, length)
        if place is None:
            if any(base <= address < limit for base, limit in self.windows.values()):
                self.strays.append((address, length))
            return
        offset = address - place.address
        bits = ((1 << length) - 1) << offset
        # a write onto bytes already written starts the next version, so the last one is taken before it lands
        if place.covered & bits:
            self.close(place)
        if not place.covered:
            index = place.opened * place.slots + place.slot
            place.opened += 1
            if place.kind == "image":
                self.order.append((place.ctx, index))
        place.covered |= bits

    def close(self, place):
        place.digests.append(digest(self.memory.read_bytes(place.address, place.length)))
        place.covered = 0

    def finish(self):
        for place in self.places:
            if place.covered:
                self.close(place)

    def outputs(self):
        # (kind, ctx, index) -> digest, the index counting the versions of every slot of the kind in turn
        found = {}
        for place in self.places:
            for version, value in enumerate(place.digests):
                found[(place.kind, place.ctx, version * place.slots + place.slot)] = value
        return found


# record

KIND_ORDER = ["frame", "ring_status", "image", "image_status", "filtered", "filtered_status"]


def record_lines(setups, watch):
    lines = []
    problems = []
    order = [(ctx, number) for ctx, number in watch.order if number < IMAGES[ctx]]
    for position, (ctx, number) in enumerate(order):
        lines.append(f"job {position} {ctx} {number}")
    found = watch.outputs()
    for setup in setups:
        limits = bounds(setup, IMAGES[setup.ctx])
        for kind in KIND_ORDER:
            for index in range(limits.get(kind, 0)):
                value = found.get((kind, setup.ctx, index))
                if value is None:
                    problems.append(f"context {setup.ctx} {kind} {index} not written")
                    value = "missing"
                lines.append(f"{kind} {setup.ctx} {index} {value}")
    return lines, problems


def parse_record(lines):
    entries = []
    for number, line in enumerate(lines, 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        words = line.split()
        if words[0] == "job" and len(words) == 4:
            entries.append((("job", int(words[1])), f"context {words[2]} image {words[3]}"))
        elif words[0] in KIND_ORDER and len(words) == 4:
            entries.append(((words[0], int(words[1]), int(words[2])), words[3]))
        else:
            raise ValueError(f"record line {number} not understood: {line}")
    return entries


def describe(key):
    if key[0] == "job":
        return f"job {key[1]} in completion order"
    return f"context {key[1]} {key[0].replace('_', ' ')} {key[2]}"


def compare(expected, seen):
    # the first entry of the record that the run does not reproduce, and the count of such entries
    seen_map = dict(seen)
    expected_map = dict(expected)
    differing = [(key, value, seen_map.get(key, "absent")) for key, value in expected if seen_map.get(key) != value]
    extra = [key for key in seen_map if key not in expected_map]
    return differing, extra


class BeforePreemptTest(CutoffMixin, TopTest):
    seed = SEED

    def build_phase(self):
        super().build_phase()
        self.cycle_limit = 2_000_000

    async def program_extension(self, setups):
        pass

    async def run_scenario(self):
        setups = scenario_setups()
        watch = OutputWatch(self.memory, setups)
        watch.attach()
        self.board.max_start_delay = 0

        await self.program_extension(setups)
        for setup in setups:
            self.add_context(setup)
            self.load_images(setup)
            if getattr(setup, "filtered", None) is not None:
                self.load_filtered(setup)
            await self.host.program(setup)
            if getattr(setup, "filtered", None) is not None:
                await self.program_filter(setup)
            if setup.adapt.on:
                await self.program_cutoff(setup)
        self.board.rng.seed(self.seed)
        self.memory.rng.seed(self.seed)
        start = self.memory.cycle
        for setup in setups:
            await self.host.run(setup.ctx)

        for setup in setups:
            await self.wait_counter(setup.ctx, "IMAGES_WRITTEN", IMAGES[setup.ctx], cycles=1_500_000, step=256)
        await ClockCycles(self.dut.clk, SETTLE_CYCLES)
        watch.finish()
        self.logger.info(f"{sum(IMAGES.values())} images in {self.memory.cycle - start} cycles, "
                         f"{len(watch.order)} image writes in all")
        for address, length in watch.strays[:10]:
            self.errors.append(f"write of {length} bytes at {address:#x}, outside the outputs of the scenario")
        lines, problems = record_lines(setups, watch)
        self.errors += problems
        return lines

    def compare_with_record(self, lines):
        path = Path(os.environ.get(RECORD_VARIABLE) or RECORD)
        if not path.exists():
            self.errors.append(f"record {path.name} not found")
            return
        expected = parse_record(path.read_text().splitlines())
        seen = parse_record(lines)
        folder = Path(os.environ.get("YSR_BUILD_DIR", os.getcwd()))
        (folder / f"before_preempt_{type(self).__name__}.txt").write_text("\n".join(lines) + "\n")
        if not expected:
            self.errors.append(f"record {path.name} holds no entries")
            return
        differing, extra = compare(expected, seen)
        self.logger.info(f"{len(expected)} entries of the record compared, {len(differing)} differ")
        if differing:
            key, want, got = differing[0]
            self.errors.append(f"{describe(key)} differs from the RTL before the extension: expected {want}, "
                               f"seen {got} ({len(differing)} of {len(expected)} entries differ)")
        for key in extra[:5]:
            self.errors.append(f"{describe(key)} is not in the record")
