import numpy as np
import pyuvm
from cocotb.triggers import ClockCycles

from filtered import TILE_READ_CLASS, FilteredMixin, rebuild_images, scene_shift, with_filter
from regmap import DEAD_BIT, EVENT_DATA_READ, EVENT_DATA_WRITE, IRQ_DEAD
from scene import ContextSetup, Scene
from tb import TopTest
from ysr_model import memory

QUIET = 1


@pyuvm.test()
class FilteredIsolationBacklog(FilteredMixin, TopTest):
    # the quiet context writes its filtered ensemble and velocity with few selected ranks and a low write limit,
    # beside backlogged contexts; everything it writes must equal its solo run
    seed = 31
    jobs = 2

    def quiet(self, relocated=False):
        setup = ContextSetup(QUIET, frames=16, hop=16, lo=13, hi=16, ring_frames=32, bus_writes=2)
        if relocated:
            setup.rebuild_programs(ring_descriptor_offset=0x400, image_descriptor_offset=0xC00,
                                   ring_data_offset=0x40000, image_data_offset=0xC0000)
        return with_filter(setup, shift=scene_shift(Scene(self.seed, setup), setup), buffers=self.jobs,
                           buffer_blocks=4, block=2, relocated=relocated)

    async def quiet_run(self, setup):
        tiles = memory.frame_bytes(setup.pixels) // memory.TILE_BYTES
        groups = setup.frames + (self.jobs - 1) * setup.hop
        self.board.stop_after[QUIET] = groups
        await self.wait_frames(setup, groups, cycles=600_000)
        await self.wait_counter(QUIET, "JOBS_DONE", self.jobs, cycles=600_000, step=256)

        async def settled():
            done = await self.host.read_context(QUIET, "BLOCKS_WRITTEN")
            return done + await self.host.read_context(QUIET, "BLOCKS_DROPPED") >= self.jobs * tiles

        await self.wait_for(settled, "the quiet context's blocks", 100_000, step=128)
        frames = self.check_frames(setup, required=groups)
        program = memory.FilteredProgram(setup.filtered)
        results = [program.job(tiles, setup.frames) for _ in range(self.jobs)]
        figures = self.check_filtered_jobs(setup, frames, program, results)
        for number in range(self.jobs):
            ensemble = np.stack(frames[number * setup.hop:number * setup.hop + setup.frames])
            self.check_velocity(setup, number, ensemble, self.job_samples(setup, results[number]["placed"], program))
        await self.check_counters(QUIET, blocks_dropped=0, frames_dropped=0, images_dropped=0)
        stored = dict(frames=frames[:groups])
        image_size = memory.frame_bytes(setup.pixels) + memory.velocity_bytes(setup.pixels)
        stored["images"] = [self.memory.read_bytes(buffer.address, image_size) for buffer in setup.images[:self.jobs]]
        stored["filtered"] = [self.memory.read_bytes(buffer.address, buffer.req_count) for buffer in setup.filtered]
        stored["statuses"] = [self.filtered_status(setup, index) for index in range(len(setup.filtered))]
        return stored, figures

    async def scenario(self):
        self.cycle_limit = 1_500_000
        self.memory.set_latency(0.3, 60)
        alone = self.quiet()
        await self.start_filtered(alone)
        solo, figures = await self.quiet_run(alone)
        self.logger.info(f"solo run: filtered NRMSE {[round(e, 1) for e in figures if e is not None]} dB")
        await self.host.stop(QUIET)
        await self.reset()
        self.board.reset_state(clear_history=True)
        self.board.stop_after.clear()
        self.setups.clear()

        quiet = self.quiet(relocated=True)
        others = [ContextSetup(2), ContextSetup(3, frames=8, hop=4, hi=8, ring_frames=12)]
        busy = ContextSetup(4)
        with_filter(busy, shift=scene_shift(Scene(self.seed, busy), busy), buffers=8)
        for setup in [busy] + others:
            if setup is busy:
                await self.start_filtered(setup)
            else:
                await self.start_context(setup)
        await self.start_filtered(quiet)
        shared, _ = await self.quiet_run(quiet)

        for number, (seen, expected) in enumerate(zip(shared["frames"], solo["frames"])):
            if not np.array_equal(seen, expected):
                self.errors.append(f"context {QUIET} frame {number} differs from its solo run")
        for name in ("images", "filtered", "statuses"):
            for number, (seen, expected) in enumerate(zip(shared[name], solo[name])):
                if seen != expected:
                    self.errors.append(f"context {QUIET} {name} {number} differs from its solo run")
        served = {ctx: await self.host.read_context(ctx, "JOBS_DONE") for ctx in (2, 3, 4)}
        if not all(served.values()):
            self.errors.append(f"the other contexts were not all served: JOBS_DONE {served}")
        self.logger.info(f"quiet context matched its solo run beside contexts with JOBS_DONE {served}")


@pyuvm.test()
class FilteredKillPhases(FilteredMixin, TopTest):
    # context 0 is killed in the projection and then in the reconstruction of its first job, while context 1
    # writes its filtered ensemble without velocity and must not notice
    seed = 31
    killed = 0

    def neighbour(self):
        setup = ContextSetup(QUIET, frames=8, hop=8, lo=1, hi=8, ring_frames=16, image_buffers=16)
        with_filter(setup, ensemble=True, velocity=False, shift=scene_shift(Scene(self.seed, setup), setup),
                    buffers=16, buffer_blocks=4, block=4)
        rebuild_images(setup, memory.velocity_bytes(setup.pixels))
        return setup

    def victim(self, relocated):
        setup = ContextSetup(self.killed, frames=8, hop=8, lo=1, hi=8, ring_frames=16)
        if relocated:
            setup.rebuild_programs(ring_descriptor_offset=0x400, image_descriptor_offset=0xC00,
                                   ring_data_offset=0x40000, image_data_offset=0xC0000)
        # one block per buffer, so that the first block's buffer is the one a kill must leave without status
        return with_filter(setup, shift=scene_shift(Scene(self.seed, setup), setup), buffers=4, buffer_blocks=1,
                           relocated=relocated)

    async def kill_in(self, where, relocated):
        ctx = self.killed
        setup = self.victim(relocated)
        tiles = memory.frame_bytes(setup.pixels) // memory.TILE_BYTES
        since = self.memory.cycle
        await self.start_filtered(setup)

        def reads():
            return len([r for r in self.memory.requests_of(ctx, write=False, traffic_class=TILE_READ_CLASS)
                        if r.cycle >= since])

        # the error ranges stay until the end, so that the cover points see the failing requests
        if where == "projection":
            await self.wait_requests(lambda: reads() > setup.frames * tiles and not self.filtered_writes(ctx, since),
                                     f"the projection of context {ctx}")
            ring = setup.ring[0].address
            self.memory.error_ranges.append((ring, ring + len(setup.ring) * setup.ring[0].req_count, "read"))
            expected = EVENT_DATA_READ
        else:
            await self.wait_requests(lambda: self.filtered_writes(ctx, since), f"the first filtered write of "
                                     f"context {ctx}")
            last = setup.filtered[-1]
            self.memory.error_ranges.append((setup.filtered[0].address, last.address + last.req_count, "write"))
            expected = EVENT_DATA_WRITE

        armed = self.memory.cycle

        async def dead():
            return (await self.host.control(ctx))["dead"]

        await self.wait_for(dead, f"context {ctx} dead", 50_000, step=16)
        seen_at = self.memory.cycle
        state = await self.host.control(ctx)
        self.note_kill(ctx, state["event"], armed)
        phase = self.note_filter_abort("kill", ctx, self.kills[-1][2], since)
        if phase != where:
            self.errors.append(f"kill meant for the {where} came in the {phase}")
        if state["event"] != expected:
            self.errors.append(f"kill in the {where}: event {state['event']:#x}, expected {expected:#x}")
        cause = await self.host.read_context(ctx, "IRQ_CAUSE")
        if not cause & IRQ_DEAD:
            self.errors.append(f"kill in the {where}: dead cause not raised, IRQ_CAUSE {cause:#x}")

        # streams cut and nothing more on the bus
        await ClockCycles(self.dut.clk, 2000)
        late = [r for r in self.memory.requests_of(ctx) if r.cycle > seen_at]
        if late:
            self.errors.append(f"kill in the {where}: {len(late)} bus requests of the dead context, first {late[0]}")
        statuses = [self.filtered_status(setup, index) for index in range(len(setup.filtered))]
        if any(statuses):
            self.errors.append(f"kill in the {where}: filtered status written {statuses}")
        if self.memory.read_word(setup.image_program.buffer_address(0) + 12):
            self.errors.append(f"kill in the {where}: image status written")
        await self.check_counters(ctx, jobs_done=0, images_written=0)
        self.logger.info(f"kill in the {where} (placed in the {phase}) after {len(self.filtered_writes(ctx, since))} "
                         f"filtered bursts")

        await self.host.stop(ctx)

        async def inactive():
            return not (await self.host.control(ctx))["active"]

        await self.wait_for(inactive, f"context {ctx} inactive", 100_000, step=64)
        await self.host.write_context(ctx, "CONTROL_CLEAR", DEAD_BIT)
        if (await self.host.control(ctx))["dead"]:
            self.errors.append(f"context {ctx} still dead after the dead clear")

    async def scenario(self):
        self.cycle_limit = 800_000
        neighbour = self.neighbour()
        tiles = memory.frame_bytes(neighbour.pixels) // memory.TILE_BYTES
        await self.start_filtered(neighbour)
        await self.kill_in("projection", relocated=False)
        await self.kill_in("reconstruction", relocated=True)

        # the neighbour stops on the next job boundary
        granted = self.granted_groups(QUIET)
        jobs = max(2, -(-(granted + 1) // neighbour.hop))
        groups = neighbour.frames + (jobs - 1) * neighbour.hop
        capacity = len(neighbour.ring) * neighbour.frames_per_buffer
        if jobs > min(len(neighbour.images), len(neighbour.filtered)) or groups > capacity:
            raise AssertionError(f"the kills took {jobs} jobs of context {QUIET}, more than its programs hold")
        self.board.stop_after[QUIET] = groups
        await self.wait_frames(neighbour, groups, cycles=400_000)
        await self.wait_counter(QUIET, "JOBS_DONE", jobs)

        async def settled():
            written = await self.host.read_context(QUIET, "BLOCKS_WRITTEN")
            return written + await self.host.read_context(QUIET, "BLOCKS_DROPPED") >= jobs * tiles

        await self.wait_for(settled, f"context {QUIET} blocks of {jobs} jobs", 100_000, step=128)
        await ClockCycles(self.dut.clk, 600)

        frames = self.check_frames(neighbour, required=groups)
        program = memory.FilteredProgram(neighbour.filtered)
        results = [program.job(tiles, neighbour.frames) for _ in range(jobs)]
        figures = self.check_filtered_jobs(neighbour, frames, program, results)
        power = memory.image_bytes(neighbour.pixels)
        speed = memory.velocity_bytes(neighbour.pixels)
        for number in range(jobs):
            buffer = neighbour.images[number]
            outcome = memory.image_outcome(buffer.req_count, neighbour.pixels, False)
            seen = self.memory.read_word(neighbour.image_program.buffer_address(number) + 12)
            if seen != outcome["status"]:
                self.errors.append(f"context {QUIET} image buffer {number}: status {seen:#010x}, expected "
                                   f"{outcome['status']:#010x}")
            if self.memory.region_touched(buffer.address + power, speed):
                self.errors.append(f"context {QUIET} image buffer {number}: written behind the power image")
        self.check_images(neighbour, frames, required=jobs)
        await self.check_filter_counters(neighbour, program)
        await self.check_counters(QUIET, jobs_done=jobs, images_written=jobs, images_dropped=0, frames_dropped=0,
                                  firings_lost=0, packets_discarded=0)
        await self.check_group_counters(QUIET)
        state = await self.host.control(QUIET)
        if state["dead"] or state["event"]:
            self.errors.append(f"context {QUIET} control {state['raw']:#x} after the kills of context {self.killed}")
        self.logger.info(f"context {QUIET}: {jobs} jobs beside the kills, filtered NRMSE "
                         f"{[round(e, 1) for e in figures if e is not None]} dB")
