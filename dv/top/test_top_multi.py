import numpy as np
import pyuvm
from cocotb.triggers import ClockCycles

from tb import TopTest, cover_event, cover_scenario
from regmap import EVENT_WINDOW
from scene import ContextSetup
from ysr_model import memory

# every test here needs the multi-context scheduler, ingress matching and per-context DMA isolation

QUIET = 1
NOISY = 2


class MultiContextTest(TopTest):
    seed = 31

    def victim(self):
        return ContextSetup(QUIET, frames=8, hop=8, hi=8, ring_frames=16)

    async def solo(self, groups, images):
        setup = self.victim()
        self.board.stop_after[QUIET] = groups
        await self.start_context(setup)
        await self.wait_frames(setup, groups)
        await self.wait_images(setup, images)
        frames = self.check_frames(setup, required=groups)
        self.check_images(setup, frames, required=images)
        image_bytes = [self.memory.read_bytes(setup.images[k].address, memory.image_bytes(setup.pixels))
                       for k in range(images)]
        await self.host.stop(QUIET)
        await self.reset()
        self.board.reset_state(clear_history=True)
        self.board.stop_after.clear()
        return frames[:groups], image_bytes

    async def compare_with_solo(self, setup, solo_frames, solo_images):
        frames = self.check_frames(setup, required=len(solo_frames))
        for number, (seen, alone) in enumerate(zip(frames, solo_frames)):
            if not np.array_equal(seen, alone):
                self.errors.append(f"context {QUIET} frame {number} differs from its solo run")
        for number, alone in enumerate(solo_images):
            seen = self.memory.read_bytes(setup.images[number].address, len(alone))
            if seen != alone:
                self.errors.append(f"context {QUIET} image {number} differs from its solo run")
        self.check_images(setup, frames, required=len(solo_images))

    def fresh_victim(self):
        setup = self.victim()
        setup.rebuild_programs(ring_descriptor_offset=0x400, image_descriptor_offset=0xC00,
                               ring_data_offset=0x40000, image_data_offset=0xC0000)
        return setup


@pyuvm.test()
class TwoContextEndToEnd(MultiContextTest):
    async def scenario(self):
        cover_scenario("end_to_end")
        first = ContextSetup(QUIET, frames=8, hop=4, hi=8, ring_frames=12, weight_acq=1, weight_svd=1)
        second = ContextSetup(NOISY, frames=8, hop=8, hi=8, ring_frames=16, weight_acq=2, weight_svd=2)
        self.memory.set_backpressure(0.2)
        self.memory.set_latency(0.1, 30)
        await self.start_context(first)
        await self.start_context(second)
        await self.wait_images(first, 3)
        await self.wait_images(second, 2)
        for setup, images in ((first, 3), (second, 2)):
            frames = self.check_frames(setup, required=setup.frames + setup.hop)
            self.check_images(setup, frames, required=images)
        self.check_credits([QUIET, NOISY])


@pyuvm.test()
class IsolationFlood(MultiContextTest):
    async def scenario(self):
        cover_scenario("isolation_flood")
        solo_frames, solo_images = await self.solo(groups=8, images=1)

        quiet = self.fresh_victim()
        noisy = ContextSetup(NOISY)
        self.board.plan.rate = 0.3
        self.board.plan.contexts = (NOISY,)
        self.board.plan.flood_every = 3
        self.board.plan.flood_user = (5 << 4) | 1
        self.board.rng.seed(self.seed)
        self.board.stop_after[QUIET] = 8
        await self.start_context(quiet)
        await self.start_context(noisy)
        await self.wait_frames(quiet, 8)
        await self.wait_images(quiet, 1)
        await self.compare_with_solo(quiet, solo_frames, solo_images)
        faults = [g for g in self.board.grants if g.fault]
        self.check_frames(noisy, allowed_skips=2 * len(faults), required=0)
        await self.check_counters(QUIET, firings_lost=0, packets_discarded=0)
        await self.check_counters(5, packets_discarded=self.board.floods_sent.get(5, 0))
        self.check_credits([QUIET, NOISY])


@pyuvm.test()
class IsolationKill(MultiContextTest):
    async def scenario(self):
        cover_scenario("isolation_kill")
        solo_frames, solo_images = await self.solo(groups=8, images=1)

        quiet = self.fresh_victim()
        noisy = ContextSetup(NOISY, frames=16, hop=16, hi=16, ring_frames=32)
        noisy.ring[2].address = noisy.limit + 0x1000
        sizes = memory.block_split(noisy.ring_buffers, noisy.ring_block)
        noisy.ring_program = memory.build_program(noisy.ring, [noisy.base + 0x80 * k for k in range(len(sizes))],
                                                  sizes)
        self.board.stop_after[QUIET] = 8
        await self.start_context(quiet)
        await self.start_context(noisy)

        async def dead():
            return (await self.host.control(NOISY))["dead"]

        await self.wait_for(dead, f"context {NOISY} dead", 200_000, step=128)
        state = await self.host.control(NOISY)
        cover_event(state["event"])
        if state["event"] != EVENT_WINDOW:
            self.errors.append(f"context {NOISY} event {state['event']:#x}, expected window")
        await self.wait_frames(quiet, 8)
        await self.wait_images(quiet, 1)
        await self.compare_with_solo(quiet, solo_frames, solo_images)
        quiet_state = await self.host.control(QUIET)
        if quiet_state["dead"]:
            self.errors.append(f"context {QUIET} died with its neighbour")
        self.check_credits([QUIET, NOISY], doomed=[NOISY])


@pyuvm.test()
class RunClearedWhileOtherFilters(MultiContextTest):
    async def scenario(self):
        cover_scenario("run_clear")
        quiet = ContextSetup(QUIET, frames=16, hop=16, hi=16, ring_frames=32)
        stopped = ContextSetup(NOISY, frames=8, hop=8, hi=8, ring_frames=16)
        await self.start_context(quiet)
        await self.start_context(stopped)
        await self.wait_frames(stopped, 4)
        await self.host.stop(NOISY)

        async def inactive():
            return not (await self.host.control(NOISY))["active"]

        await self.wait_for(inactive, f"context {NOISY} inactive", 100_000, step=128)
        await self.wait_images(quiet, 2)
        frames = self.check_frames(quiet, required=32)
        self.check_images(quiet, frames, required=2)
        partial = self.check_frames(stopped, required=4)
        if len(partial) < stopped.frames and self.images_done(stopped):
            self.errors.append(f"context {NOISY} wrote an image of an abandoned ensemble")
        await ClockCycles(self.dut.clk, 100)
        self.check_credits([QUIET, NOISY])
