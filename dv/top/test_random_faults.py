import random
import time
from dataclasses import dataclass

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles

from regmap import (DEAD_BIT, EVENT_DATA_READ, EVENT_DATA_WRITE, EVENT_DESCRIPTOR_READ, EVENT_PROGRAM,
                    EVENT_STATUS_WRITE, EVENT_WINDOW, IRQ_DEAD, REGMAP)
from scene import ContextSetup
from targets import TargetTest, small_acq
from ysr_model import memory

CONTEXTS = 8
FIRE_TIMEOUT = 2000
# run clear to ACTIVE low of a dead context; the specification gives no figure, as for the other kill tests
STOP_ALLOWANCE = 20_000
AREA_BYTES = 0x10000
RING_BUFFERS = 24
IMAGE_BUFFERS = 2
FILTERED_BUFFERS = 2

# per area: descriptor blocks, then data
RING_BLOCKS = 0x0000
IMAGE_BLOCKS = 0x0C00
FILTERED_BLOCKS = 0x0E00
RING_DATA = 0x1000
IMAGE_DATA = 0x4000
FILTERED_DATA = 0x8000

# addresses past every context's window, one area each, where a violating request points
OUTSIDE_BASE = 0xC00000

# thresholds of 2^-40 of the trace and no tolerance keep the sweeps going to their limit
SOLVE_SWEEPS = 31
SOLVE_THRESHOLD = 0x2B800000

ERROR_EVENTS = {"descriptor": EVENT_DESCRIPTOR_READ, "status": EVENT_STATUS_WRITE, "frame": EVENT_DATA_WRITE,
                "tile": EVENT_DATA_READ, "image": EVENT_DATA_WRITE, "filtered": EVENT_DATA_WRITE}

# the job phases in which each fault can be placed: tile reads exist only in the Gram and power phases, image and
# filtered writes only in the power phase, and the other requests follow the frames, which keep coming through
# the first job
PHASES = {"descriptor": ("none", "solve"), "status": ("none", "solve"), "frame": ("none", "solve"),
          "tile": ("gram",), "image": ("power",), "filtered": ("power",)}
# a status word lies in a fetched descriptor and a tile read in a frame written inside the window, so neither
# can leave the window
WINDOW_CLASSES = ("descriptor", "frame", "image", "filtered")
FIRING_FAULTS = ("short", "overlong", "misorder", "skip")
VICTIM_FRAMES = 16
VICTIM_IMAGES = 2


@dataclass
class Fault:
    kind: str
    bus_class: str
    phase: str

    @property
    def event(self):
        if self.kind == "window":
            return EVENT_WINDOW
        if self.kind == "program":
            return EVENT_PROGRAM
        return ERROR_EVENTS[self.bus_class]


def fault_plan(rng):
    # one fault of every error class, one window violation and one malformed descriptor, in a random order; the
    # requests that follow the frames take the phases none and solve, each at least once
    faults = [Fault("error", name, PHASES[name][0]) for name in PHASES]
    window = rng.choice(WINDOW_CLASSES)
    faults.append(Fault("window", window, "power" if window in ("image", "filtered") else "none"))
    faults.append(Fault("program", "descriptor", "none"))
    free = [fault for fault in faults if fault.phase == "none"]
    for fault, phase in zip(free, rng.sample(["none", "solve"] + [rng.choice(["none", "solve"])
                                                                  for _ in range(len(free) - 2)], len(free))):
        fault.phase = phase
    rng.shuffle(faults)
    return faults


def roles(seed):
    # each seed faults four contexts and compares the other four with their solo runs; seeds 1 and 2 swap the
    # roles, so that every context is faulted once and compared once
    order = random.Random(2027).sample(range(CONTEXTS), CONTEXTS)
    half = CONTEXTS // 2
    if seed % 2:
        return order[:half], order[half:]
    return order[half:], order[:half]


class RandomFaultTest(TargetTest):
    def build_phase(self):
        super().build_phase()
        self.run_cycles = {}
        self.misplaced = []

    def job_origin(self, ctx, cycle):
        return max([start for start in self.run_cycles.get(ctx, []) if start <= cycle], default=0)

    # victims

    def victim_setup(self, ctx, relocated):
        # one ring block of eight buffers and one image block of two, both ending the program, and four
        # broken firings of different kinds
        setup = ContextSetup(ctx, small_acq(8, 8, 1, samples=48), frames=8, hop=8, lo=1, hi=8, ring_frames=16,
                             ring_buffers=8, frames_per_buffer=2, ring_block=8, image_buffers=IMAGE_BUFFERS,
                             image_block=IMAGE_BUFFERS, sweeps=2)
        if relocated:
            setup.rebuild_programs(ring_descriptor_offset=0x400, image_descriptor_offset=0xC00,
                                   ring_data_offset=0x40000, image_data_offset=0xC0000)
        return setup

    def victim_firings(self, victims):
        rng = random.Random(self.seed * 7919)
        for ctx in victims:
            groups = sorted(rng.sample(range(1, 14), len(FIRING_FAULTS)))
            for group, kind in zip(groups, rng.sample(FIRING_FAULTS, len(FIRING_FAULTS))):
                self.board.plan.fixed[(ctx, group, 0)] = kind

    async def victim_output(self, setup):
        # a firing never sent or misordered is lost at its timeout at the latest, so the counts settle one
        # timeout after the grant of the last broken group
        await self.wait_frames(setup, VICTIM_FRAMES, cycles=400_000)
        await self.wait_counter(setup.ctx, "IMAGES_WRITTEN", VICTIM_IMAGES, cycles=400_000)
        last = max(group for ctx, group, _ in self.board.plan.fixed if ctx == setup.ctx)

        async def past_faults():
            return self.granted_groups(setup.ctx) > last + 1

        await self.wait_for(past_faults, f"context {setup.ctx} group {last + 1}", 100_000)
        await ClockCycles(self.dut.clk, FIRE_TIMEOUT + 1000)
        size = memory.frame_bytes(setup.pixels)
        output = dict(frames=[self.memory.read_bytes(setup.frame_address(k), size) for k in range(VICTIM_FRAMES)],
                      images=[self.memory.read_bytes(setup.images[k].address, memory.image_bytes(setup.pixels))
                              for k in range(VICTIM_IMAGES)])
        # lost firings and discarded packets depend on when the grants come, so they are held to the ingress
        # model of each run rather than to the solo run
        result = self.ingress(doomed=tuple(ctx for ctx in self.setups if ctx != setup.ctx and
                                           ctx not in self.victims))
        await self.check_ingress_counters(result, [setup.ctx])
        return output

    async def wait_counter(self, ctx, name, count, cycles, step=64):
        async def reached():
            return await self.host.read_context(ctx, name) >= count

        await self.wait_for(reached, f"context {ctx} {name} {count}", cycles, step)

    async def set_fire_timeout(self):
        await self.host.write_global("FIRE_TIMEOUT", FIRE_TIMEOUT)
        self.board.fire_timeout = FIRE_TIMEOUT

    async def solo(self, ctx):
        setup = self.victim_setup(ctx, relocated=False)
        await self.set_fire_timeout()
        self.add_context(setup)
        await self.host.program(setup)
        await self.run_context(ctx)
        output = await self.victim_output(setup)
        frames = self.check_frames(setup, required=VICTIM_FRAMES)
        self.check_images(setup, frames, required=VICTIM_IMAGES)
        await self.host.stop(ctx)
        await self.reset()
        self.board.reset_state(clear_history=True)
        self.setups.clear()
        return output

    async def run_context(self, ctx):
        self.run_cycles.setdefault(ctx, []).append(self.memory.cycle)
        await self.host.run(ctx)

    # faulty contexts

    def faulty_setup(self, ctx, number, fault):
        area = AREA_BYTES * number
        solve = fault.phase == "solve"
        # two tiles, so that a failing image or tile request never completes the job's count of its class
        setup = ContextSetup(ctx, small_acq(16, 8, 1, samples=48), frames=8, hop=8, lo=1, hi=8, ring_frames=16,
                             ring_buffers=RING_BUFFERS, frames_per_buffer=1, ring_block=1,
                             image_buffers=IMAGE_BUFFERS, image_block=1, sweeps=SOLVE_SWEEPS if solve else 2,
                             threshold=SOLVE_THRESHOLD if solve else 0)
        if solve:
            setup.tolerance = 0
        setup.rebuild_programs(ring_descriptor_offset=area + RING_BLOCKS, image_descriptor_offset=area + IMAGE_BLOCKS,
                               ring_data_offset=area + RING_DATA, image_data_offset=area + IMAGE_DATA)
        setup.filter_ensemble = fault.bus_class == "filtered"
        block = memory.block_bytes(setup.frames)
        setup.filtered = [memory.Buffer(setup.base + area + FILTERED_DATA + k * 0x1000, block, True)
                          for k in range(FILTERED_BUFFERS)]
        if fault.kind == "window" and fault.phase != "solve":
            # the first buffer or block of the class lies past the window
            if fault.bus_class == "frame":
                setup.ring[0].address = self.outside(ctx)
            elif fault.bus_class == "image":
                setup.images[0].address = self.outside(ctx)
            elif fault.bus_class == "filtered":
                setup.filtered[0].address = self.outside(ctx)
        self.rebuild(setup, area)
        if fault.kind == "program" and fault.phase == "none":
            where = setup.ring_program.buffer_address(0)
            descriptor = memory.Descriptor.from_bytes(setup.ring_program.image[where])
            descriptor.req_count += 16
            setup.ring_program.image[where] = descriptor.to_bytes()
        if fault.kind == "window" and fault.bus_class == "descriptor" and fault.phase == "none":
            setup.ring_program.command_pointer = memory.command_pointer(self.outside(ctx), 1)
        return setup

    @staticmethod
    def outside(ctx):
        # the setup zeroes its buffers, so an address past the window must not be another context's
        return OUTSIDE_BASE + AREA_BYTES * ctx

    @staticmethod
    def rebuild(setup, area):
        ring_blocks = [setup.base + area + RING_BLOCKS + 0x80 * k for k in range(len(setup.ring))]
        setup.ring_program = memory.build_program(setup.ring, ring_blocks, [1] * len(setup.ring))
        image_blocks = [setup.base + area + IMAGE_BLOCKS + 0x80 * k for k in range(len(setup.images))]
        setup.image_program = memory.build_program(setup.images, image_blocks, [1] * len(setup.images))
        filtered_blocks = [setup.base + area + FILTERED_BLOCKS + 0x80 * k for k in range(len(setup.filtered))]
        setup.filtered_program = memory.build_program(setup.filtered, filtered_blocks, [1] * len(setup.filtered))

    def error_range(self, setup, fault):
        if fault.bus_class in ("descriptor", "status"):
            address, _ = setup.ring_program.blocks[0]
            high = setup.ring_program.blocks[-1][0] + 0x80
            return (address, high, "read" if fault.bus_class == "descriptor" else "write")
        if fault.bus_class in ("frame", "tile"):
            return (setup.ring[0].address, setup.ring[-1].address + setup.ring[-1].req_count,
                    "read" if fault.bus_class == "tile" else "write")
        buffers = setup.images if fault.bus_class == "image" else setup.filtered
        return (buffers[0].address, buffers[-1].address + buffers[-1].req_count, "write")

    def load(self, setup):
        self.add_context(setup)
        for address, data in setup.filtered_program.writes():
            self.memory.write_bytes(address, data)
        for buffer in setup.filtered:
            if setup.base <= buffer.address < setup.limit:
                self.memory.write_bytes(buffer.address, bytes(buffer.req_count))
                self.memory.forget(buffer.address, buffer.req_count)

    def requests_since(self, ctx, since, traffic_class, write):
        return [r for r in self.memory.requests_of(ctx, write=write, traffic_class=traffic_class) if r.cycle >= since]

    async def arm_in_solve(self, setup, fault, since):
        # once the Gram pass of the first job has been read, the next request of the class fails; descriptors
        # more than two buffers ahead of the frames issued have not been fetched and can still be changed
        tiles = memory.frame_bytes(setup.pixels) // memory.TILE_BYTES
        await self.wait_requests(lambda: len(self.requests_since(setup.ctx, since, 3, False)) >= setup.frames * tiles,
                                 f"the Gram pass of context {setup.ctx}")
        armed = self.memory.cycle
        if fault.kind == "error":
            self.memory.error_ranges.append(self.error_range(setup, fault))
            return armed
        # with one descriptor per block, the block after the current buffer is fetched when that buffer becomes
        # current, so the blocks from two past the next frame on are still unread
        issued = len(self.requests_since(setup.ctx, since, 2, True))
        for index in range(min(issued + 2, len(setup.ring) - 1), len(setup.ring)):
            if fault.kind == "program":
                self.patch_descriptor(setup, index, malformed=True)
            elif fault.bus_class == "frame":
                self.patch_descriptor(setup, index, address=self.outside(setup.ctx))
            else:
                self.patch_descriptor(setup, index, branch=memory.command_pointer(self.outside(setup.ctx), 1))
        return armed

    def patch_descriptor(self, setup, index, malformed=False, address=None, branch=None):
        where = setup.ring_program.buffer_address(index)
        descriptor = memory.Descriptor.from_bytes(setup.ring_program.image[where])
        if malformed:
            descriptor.req_count += 16
        if address is not None:
            descriptor.address = address
        if branch is not None:
            descriptor.branch = branch
        setup.ring_program.image[where] = descriptor.to_bytes()
        self.memory.write_bytes(where, descriptor.to_bytes())

    async def wait_requests(self, predicate, what, cycles=200_000, step=4):
        waited = 0
        while not predicate():
            if waited >= cycles:
                raise AssertionError(f"watchdog: {what} not reached within {cycles} cycles")
            await ClockCycles(self.dut.clk, step)
            waited += step

    async def fault_round(self, ctx, number, fault):
        setup = self.faulty_setup(ctx, number, fault)
        self.load(setup)
        await self.host.program(setup)
        regs = REGMAP.context
        await self.host.write_context(ctx, "FILTER", regs["FILTER"].pack(ensemble=int(setup.filter_ensemble),
                                                                         velocity=0, shift=6))
        await self.host.write_context(ctx, "FILTER_CMDPTR", setup.filtered_program.command_pointer)
        before = {name: await self.host.read_context(ctx, name)
                  for name in ("FRAMES_WRITTEN", "IMAGES_WRITTEN", "JOBS_DONE", "BLOCKS_WRITTEN")}
        await self.host.write_context(ctx, "IRQ_CAUSE", 0xFFFF)
        self.board.groups.pop(ctx, None)
        self.board.angle_expected.pop(ctx, None)
        since = self.memory.cycle
        armed = since
        if fault.kind == "error" and fault.phase != "solve":
            self.memory.error_ranges.append(self.error_range(setup, fault))
        await self.run_context(ctx)
        if fault.phase == "solve":
            armed = await self.arm_in_solve(setup, fault, since)

        async def dead():
            return (await self.host.control(ctx))["dead"]

        await self.wait_for(dead, f"context {ctx} dead by {fault}", 200_000, step=32)
        seen_at = self.memory.cycle
        state = await self.host.control(ctx)
        self.note_kill(ctx, state["event"], armed)
        phase = self.job_phase(ctx, self.kills[-1][2])
        if phase != fault.phase:
            self.misplaced.append(f"context {ctx} {fault.kind} {fault.bus_class}: placed in {phase}, "
                                  f"drawn {fault.phase}")
        if state["event"] != fault.event:
            self.errors.append(f"context {ctx} {fault}: event {state['event']:#x}, expected {fault.event:#x}")
            pointers = {name: hex(await self.host.read_context(ctx, name))
                        for name in ("RING_CMDPTR", "IMAGE_CMDPTR", "FILTER_CMDPTR")}
            self.logger.info(f"context {ctx} round {number} started at cycle {since}, dead seen at {seen_at}, "
                             f"programs {pointers}, requests " + "; ".join(
                                 f"{r.cycle} {'W' if r.write else 'R'} class {r.traffic_class} {r.address:#x}"
                                 f" {r.data[:16].hex() if r.data else ''}"
                                 for r in self.memory.requests_of(ctx) if r.cycle >= since)[:3000])
        cause = await self.host.read_context(ctx, "IRQ_CAUSE")
        if not cause & IRQ_DEAD:
            self.errors.append(f"context {ctx} {fault}: dead cause not raised, IRQ_CAUSE {cause:#x}")

        # stop and recover; nothing of the context reaches the bus once it is dead
        start = self.memory.cycle
        await self.host.stop(ctx)

        async def inactive():
            return not (await self.host.control(ctx))["active"]

        await self.wait_for(inactive, f"context {ctx} inactive", STOP_ALLOWANCE + 10_000, step=32)
        if self.memory.cycle - start > STOP_ALLOWANCE:
            self.errors.append(f"context {ctx} {fault}: ACTIVE low {self.memory.cycle - start} cycles after run "
                               f"clear, allowance {STOP_ALLOWANCE}")
        late = self.memory.presented_after(ctx, seen_at)
        if late:
            self.errors.append(f"context {ctx} {fault}: {len(late)} bus requests presented after it was seen dead, first "
                               f"{late[0]}")
        await self.check_faulty_output(setup, fault, since, before)
        await self.host.write_context(ctx, "CONTROL_CLEAR", DEAD_BIT)
        state = await self.host.control(ctx)
        if state["dead"] or state["run"] or state["active"] or state["event"]:
            self.errors.append(f"context {ctx} control {state['raw']:#x} after dead clear")
        return phase

    async def check_faulty_output(self, setup, fault, since, before):
        # frames written before the kill are exact and counted, no image or block completes in the first job, and
        # no status is left in a buffer the killed job did not finish
        ctx = setup.ctx
        scene = self.scenes[ctx]
        groups = [g.group for g in self.board.grants if g.ctx == ctx and g.cycle >= since and g.end_cycle >= 0]
        written = self.frames_written(setup)
        for number in range(min(written, len(groups))):
            frame = self.captured_frame(setup, number)
            if not (frame == scene.frame(groups[number])).all():
                self.errors.append(f"context {ctx} {fault}: frame {number} differs from group {groups[number]}")
        if written > len(groups):
            self.errors.append(f"context {ctx} {fault}: {written} frames in memory for {len(groups)} groups sent")
        after = {name: await self.host.read_context(ctx, name) for name in before}
        counted = after["FRAMES_WRITTEN"] - before["FRAMES_WRITTEN"]
        if not written - 1 <= counted <= written:
            self.errors.append(f"context {ctx} {fault}: FRAMES_WRITTEN grew by {counted} with {written} frames in "
                               f"memory")
        images = 0
        for index, buffer in enumerate(setup.images):
            status = self.memory.read_word(setup.image_program.buffer_address(index) + 12)
            images += setup.base <= buffer.address < setup.limit and memory.parse_status(status).complete
        grown = {name: after[name] - before[name] for name in ("IMAGES_WRITTEN", "JOBS_DONE", "BLOCKS_WRITTEN")}
        if grown["IMAGES_WRITTEN"] != images or not images <= grown["JOBS_DONE"] <= images + 1:
            self.errors.append(f"context {ctx} {fault}: IMAGES_WRITTEN +{grown['IMAGES_WRITTEN']}, JOBS_DONE "
                               f"+{grown['JOBS_DONE']} with {images} image statuses in memory")
        if fault.bus_class in ("image", "filtered") and (images or grown["BLOCKS_WRITTEN"]):
            self.errors.append(f"context {ctx} {fault}: {images} images and {grown['BLOCKS_WRITTEN']} blocks "
                               f"completed by the killed job")
        statuses = [self.memory.read_word(setup.filtered_program.buffer_address(k) + 12)
                    for k in range(len(setup.filtered))]
        if any(statuses):
            self.errors.append(f"context {ctx} {fault}: filtered status written {statuses}")

    async def faulty_context(self, ctx, faults):
        phases = []
        for number, fault in enumerate(faults):
            phases.append(await self.fault_round(ctx, number, fault))
        return phases

    async def scenario(self):
        started = time.monotonic()
        faulty, victims = roles(self.seed)
        self.victims = victims
        rng = random.Random(self.seed)
        plans = {ctx: fault_plan(rng) for ctx in faulty}
        self.victim_firings(victims)
        self.logger.info(f"seed {self.seed}: faulty contexts {faulty}, victims {victims}")
        for ctx, faults in plans.items():
            self.logger.info(f"context {ctx}: " + ", ".join(f"{f.kind} {f.bus_class} in {f.phase}" for f in faults))

        alone = {}
        for ctx in victims:
            alone[ctx] = await self.solo(ctx)

        await self.set_fire_timeout()
        shared = [self.victim_setup(ctx, relocated=True) for ctx in victims]
        for setup in shared:
            self.add_context(setup)
            await self.host.program(setup)
        for setup in shared:
            await self.run_context(setup.ctx)
        running = [cocotb.start_soon(self.faulty_context(ctx, plans[ctx])) for ctx in faulty]
        outputs = {}
        for setup in shared:
            outputs[setup.ctx] = await self.victim_output(setup)
        for task in running:
            await task

        for setup in shared:
            ctx = setup.ctx
            for name in ("frames", "images"):
                for number, (seen, expected) in enumerate(zip(outputs[ctx][name], alone[ctx][name])):
                    if seen != expected:
                        self.errors.append(f"victim context {ctx} {name[:-1]} {number} differs from its solo run")
            state = await self.host.control(ctx)
            if state["dead"] or not state["run"]:
                self.errors.append(f"victim context {ctx} control {state['raw']:#x}")
            await self.host.stop(ctx)
        for text in self.misplaced:
            self.logger.info(f"phase not reached: {text}")
        self.record(f"seed {self.seed}: {sum(len(p) for p in plans.values())} faults on contexts {faulty}, "
                    f"victims {victims} equal to their solo runs; {len(self.misplaced)} faults placed outside "
                    f"their drawn phase; {self.memory.cycle} cycles in {time.monotonic() - started:.0f} s")


@pyuvm.test()
class RandomFaultSeed1(RandomFaultTest):
    expected_cycles = 337_000
    seed = 1


@pyuvm.test()
class RandomFaultSeed2(RandomFaultTest):
    expected_cycles = 270_000
    seed = 2


