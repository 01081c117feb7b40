import numpy as np
import pyuvm

from filtered import FilteredMixin, scene_shift, with_filter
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
