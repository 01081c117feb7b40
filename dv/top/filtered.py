import numpy as np
from cocotb.triggers import ClockCycles
from cocotb_coverage.coverage import CoverPoint

from regmap import REGMAP
from targets import looped
from ysr_model import memory, svd

FILTER_BLOCK_OFFSET = 0x12000
FILTER_DATA_OFFSET = 0x20000
FILTER_BLOCK_RELOCATED = 0x13000
FILTER_DATA_RELOCATED = 0xD0000
FILTERED_CLASS = 5
TILE_READ_CLASS = 3
NRMSE_LIMIT_DB = -50.0
PHASE_LSB_LIMIT = 2
PHASE_RMS_LIMIT = np.pi / 256
POWER_RANGE_DB = 20.0

# the random-latency memory of the filtered tests: this share of beats is held for 1 to the given cycles
LATENCY_PROBABILITY = 0.3
LATENCY_CYCLES = 12

IRQ_FILTER_DONE = REGMAP.field("IRQ_CAUSE", "FILTER_DONE").mask
IRQ_BLOCK_DROPPED = REGMAP.field("IRQ_CAUSE", "BLOCK_DROPPED").mask
IRQ_VELOCITY_SKIPPED = REGMAP.field("IRQ_CAUSE", "VELOCITY_SKIPPED").mask

ENABLES = ["ensemble", "velocity", "both"]
SELECTIONS = ["one", "all", "between"]
DROP_CAUSES = ["program_ended", "hold_limit", "small_buffer", "velocity_skip"]
ABORT_POINTS = ["kill_projection", "kill_reconstruction", "clear_projection", "clear_reconstruction"]


@CoverPoint("top.filter.enable", xf=lambda setup: enable_name(setup), bins=ENABLES)
@CoverPoint("top.filter.selected", xf=lambda setup: selection_name(setup), bins=SELECTIONS)
def cover_filter_setup(setup):
    pass


@CoverPoint("top.filter.drop", xf=lambda cause: cause, bins=DROP_CAUSES)
def cover_filter_drop(cause):
    pass


@CoverPoint("top.filter.abort", xf=lambda point: point, bins=ABORT_POINTS)
def cover_filter_abort(point):
    pass


def enable_name(setup):
    if setup.filter_ensemble and setup.filter_velocity:
        return "both"
    return "ensemble" if setup.filter_ensemble else "velocity"


def selection_name(setup):
    selected = setup.hi - setup.lo
    if selected == 1:
        return "one"
    return "all" if selected == setup.frames else "between"


def filtered_buffers(base, count, size, irq=True):
    return [memory.Buffer(base + k * size, size, irq) for k in range(count)]


def with_filter(setup, ensemble=True, velocity=True, shift=5, buffers=4, buffer_blocks=4, block=2, sizes=None,
                irq=True, velocity_room=True, relocated=False):
    # the filtered program and, with velocity, image buffers with room for the velocity image
    setup.filter_ensemble = ensemble
    setup.filter_velocity = velocity
    setup.filter_shift = shift
    descriptors = FILTER_BLOCK_RELOCATED if relocated else FILTER_BLOCK_OFFSET
    data = FILTER_DATA_RELOCATED if relocated else FILTER_DATA_OFFSET
    if sizes is None:
        sizes = [buffer_blocks * memory.block_bytes(setup.frames)] * buffers
    setup.filtered = []
    address = setup.base + data
    for size in sizes:
        setup.filtered.append(memory.Buffer(address, size, irq))
        address += -(-size // 0x1000) * 0x1000
    split = memory.block_split(len(setup.filtered), block)
    setup.filtered_program = memory.build_program(setup.filtered,
                                                  [setup.base + descriptors + 0x80 * k for k in range(len(split))],
                                                  split)
    if velocity and velocity_room:
        rebuild_images(setup, memory.velocity_bytes(setup.pixels))
    return setup


def rebuild_images(setup, spare, sizes=None, offset=None):
    first = setup.images[0].address if offset is None else setup.base + offset
    if sizes is None:
        setup.images = memory.image_buffers(first, setup.pixels, setup.image_buffers, setup.image_irq, spare)
    else:
        setup.images = []
        address = first
        for size in sizes:
            setup.images.append(memory.Buffer(address, size, setup.image_irq))
            address += -(-size // 0x1000) * 0x1000
    split = memory.block_split(len(setup.images), setup.image_block)
    blocks = [setup.image_program.blocks[0][0] + 0x80 * k for k in range(len(split))]
    setup.image_program = memory.build_program(setup.images, blocks, split)


def loop_filtered(setup):
    program = setup.filtered_program
    address, count = program.blocks[-1]
    last = address + memory.DESCRIPTOR_BYTES * (count - 1)
    descriptor = memory.Descriptor.from_bytes(program.image[last])
    descriptor.branch = program.command_pointer
    program.image[last] = descriptor.to_bytes()
    return setup


def scene_shift(scene, setup, first_group=0):
    # filter shift from the blood level of the first ensemble the scene will give
    frames = np.stack([scene.frame(group) for group in range(first_group, first_group + setup.frames)])
    return svd.blood_level_shift(frames, setup.lo, setup.hi)


class FilteredMixin:
    """Programs, observes and checks the filtered program and the velocity image of top-level contexts."""

    def filtered_setups(self):
        return [setup for setup in self.setups.values() if getattr(setup, "filtered", None) is not None]

    def load_filtered(self, setup):
        for address, data in setup.filtered_program.writes():
            self.memory.write_bytes(address, data)
        for buffer in setup.filtered:
            self.memory.write_bytes(buffer.address, bytes(buffer.req_count))
            self.memory.forget(buffer.address, buffer.req_count)
        for buffer in setup.images:
            self.memory.write_bytes(buffer.address, bytes(buffer.req_count))
            self.memory.forget(buffer.address, buffer.req_count)

    async def program_filter(self, setup):
        regs = REGMAP.context
        await self.host.write_context(setup.ctx, "FILTER",
                                      regs["FILTER"].pack(ensemble=int(setup.filter_ensemble),
                                                          velocity=int(setup.filter_velocity),
                                                          shift=setup.filter_shift))
        await self.host.write_context(setup.ctx, "FILTER_CMDPTR", setup.filtered_program.command_pointer)

    async def start_filtered(self, setup, scene=None):
        self.add_context(setup, scene)
        self.load_filtered(setup)
        await self.host.program(setup)
        await self.program_filter(setup)
        await self.host.run(setup.ctx)

    async def start_all_filtered(self, setups):
        for setup in setups:
            self.add_context(setup)
            await self.host.program(setup)
            if getattr(setup, "filtered", None) is not None:
                self.load_filtered(setup)
                await self.program_filter(setup)
        for setup in setups:
            await self.host.run(setup.ctx)

    async def start_all_looped(self, setups, ctx):
        # context ctx writes its filtered ensemble and velocity, and its programs loop for a long run
        setups = list(setups)
        for setup in setups:
            if setup.ctx == ctx:
                with_filter(setup, shift=4, buffers=8, buffer_blocks=1, block=4)
                looped(setup)
                loop_filtered(setup)
        await self.start_all_filtered(setups)

    # observation

    def filtered_writes(self, ctx, since=0):
        return [r for r in self.memory.requests_of(ctx, write=True, traffic_class=FILTERED_CLASS) if r.cycle >= since]

    def filtered_status(self, setup, index):
        return self.memory.read_word(setup.filtered_program.buffer_address(index) + 12)

    def read_block(self, setup, placement, program):
        address = program.address(placement)
        return memory.unpack_block(self.memory.read_bytes(address, memory.block_bytes(setup.frames)), setup.frames)

    def job_samples(self, setup, placements, program):
        # the written samples of one job's placed blocks, (tiles x 64, N, 2), unplaced tiles zero
        tiles = memory.frame_bytes(setup.pixels) // memory.TILE_BYTES
        samples = np.zeros((tiles * memory.TILE_PIXELS, setup.frames, 2), dtype=np.int64)
        for placement in placements:
            start = placement.tile * memory.TILE_PIXELS
            samples[start:start + memory.TILE_PIXELS] = self.read_block(setup, placement, program)
        return samples

    def velocity_codes(self, setup, number):
        address = setup.images[number].address + memory.frame_bytes(setup.pixels)
        data = self.memory.read_bytes(address, memory.velocity_bytes(setup.pixels))
        if any(data[2 * setup.pixels:]):
            self.errors.append(f"context {setup.ctx} velocity image {number}: padding not zero")
        return memory.unpack_velocity(data, setup.pixels)

    # checks

    def check_filtered_samples(self, setup, number, written, ensemble, tiles_placed):
        # written: samples of the job's placed tiles; expected from the float64 chain
        pixels = setup.pixels
        reference = svd.filtered_reference(ensemble, setup.lo, setup.hi) * 2.0 ** setup.filter_shift
        reference = np.clip(reference.real, -32768, 32767) + 1j * np.clip(reference.imag, -32768, 32767)
        rows = [p for tile in tiles_placed for p in range(tile * 64, min(pixels, tile * 64 + 64))]
        if not rows:
            return None
        measured = svd.complex_samples(written[rows])
        if np.any(written[pixels:]) and (len(written) // 64 - 1) in tiles_placed:
            self.errors.append(f"context {setup.ctx} job {number}: filtered samples past P are not zero")
        if not np.any(reference[rows]):
            if np.any(measured):
                self.errors.append(f"context {setup.ctx} job {number}: nonzero samples of a zero reference")
            return float("-inf")
        error = svd.nrmse_db(measured.view(np.float64), reference[rows].view(np.float64))
        if error > NRMSE_LIMIT_DB:
            self.errors.append(f"context {setup.ctx} job {number}: filtered NRMSE {error:.1f} dB above "
                               f"{NRMSE_LIMIT_DB} dB")
        return error

    def check_velocity(self, setup, number, ensemble, written=None):
        codes = self.velocity_codes(setup, number)
        figures = {}
        if written is not None:
            exact = svd.velocity_codes(written[:setup.pixels])
            distance = svd.code_distance(codes, exact)
            figures["lsb"] = int(distance.max(initial=0))
            if distance.max(initial=0) > PHASE_LSB_LIMIT:
                pixel = int(np.argmax(distance))
                self.errors.append(f"context {setup.ctx} image {number} pixel {pixel}: phase {codes[pixel]}, the "
                                   f"written samples give {exact[pixel]}")
        samples = svd.filtered_samples_reference(ensemble, setup.lo, setup.hi, setup.filter_shift)
        power = svd.filtered_power(svd.filtered_reference(ensemble, setup.lo, setup.hi))
        if power.max(initial=0.0) > 0.0:
            strong = power >= power.max() * 10 ** (-POWER_RANGE_DB / 10)
            reference = svd.lag_one_reference(svd.complex_samples(samples))
            error = svd.phase_error_radians(codes[strong], reference[strong])
            rms = float(np.sqrt(np.mean(error ** 2)))
            figures["rms"] = rms
            if rms > PHASE_RMS_LIMIT:
                self.errors.append(f"context {setup.ctx} image {number}: phase {rms / np.pi * 256:.2f} x 2^-8 pi "
                                   f"RMS against the float64 chain")
        elif np.any(codes):
            self.errors.append(f"context {setup.ctx} image {number}: nonzero phase of a zero ensemble")
        return figures

    def check_filtered_jobs(self, setup, frames, program, results, check_statuses=True):
        # every job's placed blocks against the float64 chain, statuses as the program model gives them
        figures = []
        for result in results:
            number = result["job"]
            start = number * setup.hop
            if start + setup.frames > len(frames):
                self.errors.append(f"context {setup.ctx} job {number}: its frames were not all written")
                continue
            ensemble = np.stack(frames[start:start + setup.frames])
            written = self.job_samples(setup, result["placed"], program)
            tiles = [p.tile for p in result["placed"]]
            error = self.check_filtered_samples(setup, number, written, ensemble, tiles)
            figures.append(error)
        if check_statuses:
            for index, word in program.statuses.items():
                seen = self.filtered_status(setup, index)
                if seen != word:
                    self.errors.append(f"context {setup.ctx} filtered buffer {index}: status {seen:#010x}, "
                                       f"expected {word:#010x}")
        return figures

    async def check_filter_counters(self, setup, program, skipped=0):
        await self.check_counters(setup.ctx, blocks_written=program.blocks_written,
                                  blocks_dropped=program.blocks_dropped, velocities_skipped=skipped)
        cause = await self.host.read_context(setup.ctx, "IRQ_CAUSE")
        expected = {IRQ_FILTER_DONE: program.filter_done > 0, IRQ_BLOCK_DROPPED: program.block_dropped_cause,
                    IRQ_VELOCITY_SKIPPED: skipped > 0}
        for bit, value in expected.items():
            if bool(cause & bit) != value:
                self.errors.append(f"context {setup.ctx} IRQ_CAUSE {cause:#x}: bit {bit.bit_length() - 1} "
                                   f"should be {int(value)}")

    async def wait_counter(self, ctx, name, count, cycles=400_000, step=64):
        async def reached():
            return await self.host.read_context(ctx, name) >= count

        await self.wait_for(reached, f"context {ctx} {name} {count}", cycles, step)

    async def wait_requests(self, predicate, what, cycles=400_000, step=8):
        # polls the bus record, which reacts within a few cycles
        waited = 0
        while not predicate():
            if waited >= cycles:
                raise AssertionError(f"watchdog: {what} not reached within {cycles} cycles")
            await ClockCycles(self.dut.clk, step)
            waited += step

    async def wait_written(self, setup, images, program=None, cycles=100_000):
        # JOBS_DONE counts a job when its image is handed over, so the buffers are read only once the image
        # statuses have been answered (IMAGES_WRITTEN), every block is written or dropped and every filtered
        # status word of the model is in memory; a written status word is never zero
        await self.wait_counter(setup.ctx, "IMAGES_WRITTEN", images, cycles=cycles, step=64)
        if program is None or not setup.filter_ensemble:
            return
        blocks = program.blocks_written + program.blocks_dropped

        async def settled():
            written = await self.host.read_context(setup.ctx, "BLOCKS_WRITTEN")
            return written + await self.host.read_context(setup.ctx, "BLOCKS_DROPPED") >= blocks

        await self.wait_for(settled, f"context {setup.ctx} {blocks} blocks written or dropped", cycles, step=64)

        async def statuses_written():
            return all(self.filtered_status(setup, index) for index in program.statuses)

        await self.wait_for(statuses_written, f"context {setup.ctx} filtered statuses", cycles, step=64)

    def filter_phase(self, ctx, cycle, since=0):
        # from the job's own requests since it started: reconstruction once it has written a filtered burst,
        # projection once it reads beyond its Gram pass
        setup = self.setups.get(ctx)
        if setup is None:
            return "none"
        tiles = memory.frame_bytes(setup.pixels) // memory.TILE_BYTES
        reads = 0
        filtered = 0
        for request in self.memory.requests_of(ctx):
            if request.cycle < since:
                continue
            if request.cycle > cycle:
                break
            if not request.write and request.traffic_class == TILE_READ_CLASS:
                reads += 1
            elif request.write and request.traffic_class == FILTERED_CLASS:
                filtered += 1
        if filtered:
            return "reconstruction"
        if reads > setup.frames * tiles:
            return "projection"
        return "other"

    def note_filter_abort(self, kind, ctx, cycle, since=0):
        phase = self.filter_phase(ctx, cycle, since)
        if phase in ("projection", "reconstruction"):
            if not hasattr(self, "filter_aborts"):
                self.filter_aborts = []
            self.filter_aborts.append(f"{kind}_{phase}")
        return phase

    def sample_filter_coverage(self):
        for setup in self.filtered_setups():
            cover_filter_setup(setup)
        for point in getattr(self, "filter_aborts", []):
            cover_filter_abort(point)

    def check_phase(self):
        self.sample_filter_coverage()
        super().check_phase()
