import pyuvm
from cocotb.triggers import ClockCycles

import test_targets_ci
from filtered import FILTER_DATA_OFFSET, FilteredMixin, cover_filter_drop, scene_shift, with_filter
from scene import ContextSetup, Scene
from targets import TargetTest
from ysr_model import memory

HOLD_LIMIT = 256
TILE_ALLOWANCE = 64


@pyuvm.test()
class FilteredSlowResponses(FilteredMixin, TargetTest):
    # context 7's filtered buffers answer writes after 600 cycles with a write limit of 1, so the hold limit cuts
    # its filtered ensemble; its job keeps its length and its neighbour keeps its solo output. One job whose
    # frames are all written before it starts keeps the slow writes away from its own frames.
    expected_cycles = 58_500
    slow = 7
    response_delay = 600
    jobs = 1

    def neighbour(self):
        return ContextSetup(0, frames=8, hop=4, hi=8, ring_frames=12)

    def slow_setup(self):
        setup = ContextSetup(self.slow, frames=8, hop=8, hi=8, ring_frames=16, bus_writes=1)
        return with_filter(setup, shift=scene_shift(Scene(self.seed, setup), setup), buffers=4, buffer_blocks=4)

    async def slow_jobs(self, setup):
        await self.wait_counter(self.slow, "JOBS_DONE", self.jobs, cycles=600_000, step=256)
        tiles = memory.frame_bytes(setup.pixels) // memory.TILE_BYTES

        async def settled():
            done = await self.host.read_context(self.slow, "BLOCKS_WRITTEN")
            return done + await self.host.read_context(self.slow, "BLOCKS_DROPPED") >= self.jobs * tiles

        await self.wait_for(settled, "the slow context's blocks", 100_000, step=128)
        await ClockCycles(self.dut.clk, 2000)
        cycles = await self.host.read_context(self.slow, "SVD_CYCLES")
        return cycles / await self.host.read_context(self.slow, "JOBS_DONE")

    async def scenario(self):
        neighbour = self.neighbour()
        groups, images = 12, 2
        self.board.stop_after[0] = groups
        await self.start_context(neighbour)
        await self.wait_frames(neighbour, groups)
        await self.wait_images(neighbour, images)
        frames = self.check_frames(neighbour, required=groups)
        self.check_images(neighbour, frames, required=images)
        size = memory.frame_bytes(neighbour.pixels)
        alone = [self.memory.read_bytes(neighbour.frame_address(k), size) for k in range(groups)]
        alone += [self.memory.read_bytes(neighbour.images[k].address, size) for k in range(images)]
        await self.host.stop(0)
        await self.reset()
        self.board.reset_state(clear_history=True)
        self.board.stop_after.clear()
        self.setups.clear()

        # the slow context at full speed sets the job length
        fast = self.slow_setup()
        self.board.stop_after[self.slow] = fast.frames + (self.jobs - 1) * fast.hop
        await self.start_filtered(fast)
        baseline = await self.slow_jobs(fast)
        await self.check_counters(self.slow, blocks_dropped=0)
        await self.host.stop(self.slow)
        await self.reset()
        self.board.reset_state(clear_history=True)
        self.board.stop_after.clear()
        self.setups.clear()

        neighbour = self.neighbour()
        slow = self.slow_setup()
        data = slow.base + FILTER_DATA_OFFSET
        self.memory.slow_down(responses=[(data, slow.limit, self.response_delay)])
        self.board.stop_after[0] = groups
        await self.start_context(neighbour)
        await self.start_filtered(slow)
        await self.wait_frames(neighbour, groups, cycles=600_000)
        await self.wait_images(neighbour, images, cycles=600_000)
        per_job = await self.slow_jobs(slow)
        seen = [self.memory.read_bytes(neighbour.frame_address(k), size) for k in range(groups)]
        seen += [self.memory.read_bytes(neighbour.images[k].address, size) for k in range(images)]
        for number, (now, before) in enumerate(zip(seen, alone)):
            if now != before:
                self.errors.append(f"neighbour {'frame' if number < groups else 'image'} "
                                   f"{number if number < groups else number - groups} differs from its solo run")
        await self.check_counters(0, frames_dropped=0, images_dropped=0)

        # the cut blocks of each job from its buffer's status, then the whole program against the model
        tiles = memory.frame_bytes(slow.pixels) // memory.TILE_BYTES
        block = memory.block_bytes(slow.frames)
        program = memory.FilteredProgram(slow.filtered)
        results = []
        for number in range(self.jobs):
            status = memory.parse_status(self.filtered_status(slow, number))
            complete = (slow.filtered[number].req_count - status.res_count) // block
            results.append(program.job(tiles, slow.frames, cut_at=complete if complete < tiles else None))
        slow_frames = self.check_frames(slow, required=slow.frames + (self.jobs - 1) * slow.hop)
        self.check_filtered_jobs(slow, slow_frames, program, results)
        await self.check_counters(self.slow, blocks_written=program.blocks_written,
                                  blocks_dropped=program.blocks_dropped)
        # its image may wait behind the slow writes past the hold limit too, which costs only its own image
        images_dropped = await self.host.read_context(self.slow, "IMAGES_DROPPED")
        if program.blocks_dropped == 0:
            self.errors.append("no filtered block was cut, so the hold limit was not reached")
        else:
            cover_filter_drop("hold_limit")
        allowance = HOLD_LIMIT + TILE_ALLOWANCE
        self.record(f"context {self.slow}: {program.blocks_dropped} blocks dropped, {images_dropped} images "
                    f"dropped, {per_job:.0f} SVD cycles per job against {baseline:.0f} at full speed, allowance "
                    f"{allowance}")
        if per_job > baseline + allowance:
            self.errors.append(f"slow filtered writes held the SVD engine: {per_job:.0f} cycles per job against "
                               f"{baseline:.0f}")
        if not self.memory.delayed["response"]:
            self.errors.append("no write response was delayed")


@pyuvm.test()
class FairnessSvdFilteredShort(FilteredMixin, test_targets_ci.FairnessSvdShort):
    # context 2 writes its filtered ensemble and velocity into looped programs; shares stay within the target
    expected_cycles = 171_000
    filtered_ctx = 2

    async def start_all(self, setups):
        await self.start_all_looped(setups, self.filtered_ctx)

    def check_phase(self):
        blocks = [r for r in self.memory.requests_of(self.filtered_ctx, write=True, traffic_class=5)]
        self.record(f"context {self.filtered_ctx}: {len(blocks)} filtered bursts written")
        if not blocks:
            self.errors.append(f"context {self.filtered_ctx} wrote no filtered burst")
        super().check_phase()

