import pyuvm
from cocotb.triggers import ClockCycles

from filtered import FILTERED_CLASS, TILE_READ_CLASS, scene_shift, with_filter
from regmap import EVENT_DATA_READ, IRQ_DEAD
from scene import ContextSetup, Scene, default_acq
from test_top_filtered import FilteredTopTest
from ysr_model import memory

# cycles the memory takes for each 64-byte beat of the last burst of the first job
BEAT_STALL = 1000
# cycles the memory holds the write response of the burst before the last one of the first job, far longer than
# the next job takes to reach its projection and to hold the stream to the hold limit
RESPONSE_STALL = 20_000


def drain_setup(seed, **options):
    setup = ContextSetup(0, default_acq(cols=8, rows=16), frames=8, hop=1, lo=1, hi=8, ring_frames=16, sweeps=2,
                         **options)
    shift = scene_shift(Scene(seed, setup), setup)
    return with_filter(setup, ensemble=True, velocity=False, shift=shift, buffers=3, buffer_blocks=3, block=1)


class DrainTest(FilteredTopTest):
    async def kill(self, setup, armed, job_start):
        # a read error on the ring kills context 0 in the projection of job 1
        ring = setup.ring[0].address
        self.memory.error_ranges.append((ring, ring + len(setup.ring) * setup.ring[0].req_count, "read"))

        async def dead():
            return (await self.host.control(0))["dead"]

        await self.wait_for(dead, "context 0 dead", 50_000, step=16)
        seen_at = self.memory.cycle
        state = await self.host.control(0)
        self.note_kill(0, state["event"], armed)
        phase = self.note_filter_abort("kill", 0, self.kills[-1][2], job_start)
        if state["event"] != EVENT_DATA_READ:
            self.errors.append(f"event {state['event']:#x}, expected {EVENT_DATA_READ:#x}")
        cause = await self.host.read_context(0, "IRQ_CAUSE")
        if not cause & IRQ_DEAD:
            self.errors.append(f"dead cause not raised: IRQ_CAUSE {cause:#x}")
        await ClockCycles(self.dut.clk, 2000)
        late = self.memory.presented_after(0, seen_at)
        if late:
            self.errors.append(f"{len(late)} bus requests presented by the dead context, first {late[0]}")
        return phase, seen_at


class PreviousBlockDrains(DrainTest):
    # job 1 of context 0 reaches its projection while the last burst of job 0 still waits for a slow write
    # channel, and is then stopped by a kill or a run clear
    action = None

    def drain_setup(self):
        return drain_setup(self.seed)

    async def scenario(self):
        setup = self.drain_setup()
        tiles = memory.frame_bytes(setup.pixels) // memory.TILE_BYTES
        block = memory.block_bytes(setup.frames)
        first = setup.filtered[0].address
        last_block = first + (tiles - 1) * block
        last_burst = last_block + block - memory.TILE_BYTES
        self.memory.slow_down(writes=[(last_burst, last_block + block, BEAT_STALL)])
        groups = setup.frames + setup.hop
        self.board.stop_after[0] = groups
        await self.start_filtered(setup)

        def reads():
            return len(self.memory.requests_of(0, write=False, traffic_class=TILE_READ_CLASS))

        # job 0 reads every tile twice and job 1 once before its projection
        await self.wait_requests(lambda: reads() > 3 * setup.frames * tiles, "the projection of job 1", step=4)
        armed = self.memory.cycle
        job_start = self.memory.requests_of(0, write=False, traffic_class=TILE_READ_CLASS)[
            2 * setup.frames * tiles].cycle
        draining = not self.memory.region_written(last_block, block)
        jobs_at_abort = await self.host.read_context(0, "JOBS_DONE")
        if not draining:
            self.errors.append("the last block of job 0 was written before job 1 reached its projection; the "
                               "test needs it still in the write channel")
        if jobs_at_abort != 1:
            self.errors.append(f"JOBS_DONE {jobs_at_abort} when job 1 reached its projection, expected 1")
        if self.action == "clear":
            await self.host.stop(0)
            phase = self.note_filter_abort("clear", 0, self.clears[-1][1], job_start)
        else:
            phase, _ = await self.kill(setup, armed, job_start)
        reads = self.memory.requests_of(0, write=False, traffic_class=TILE_READ_CLASS)
        bursts = [r.cycle for r in self.filtered_writes(0) if last_block <= r.address < last_block + block]
        self.logger.info(f"{self.action} at cycle {armed} in the {phase} of job 1, which started at cycle "
                         f"{reads[2 * setup.frames * tiles].cycle}; the last block of job 0 is "
                         f"{'still' if draining else 'no longer'} in the write channel, its bursts issued at "
                         f"cycles {bursts}")

        await self.recover(setup, dead=self.action == "kill", reset_board=False)
        pointer = await self.host.read_context(0, "FILTER_CMDPTR")
        frames = self.check_frames(setup, required=groups)
        program = memory.FilteredProgram(setup.filtered)
        if self.action == "clear":
            await self.check_cleared(setup, program, frames, tiles, pointer)
        else:
            await self.check_killed(setup, program, frames, tiles)
        self.board.reset_state(clear_history=True)

    async def check_cleared(self, setup, program, frames, tiles, pointer):
        # job 0 retires its buffer with a status; job 1 starts the next buffer, is abandoned after the block of
        # its tile 0, and leaves that buffer current and without status
        results = [program.job(tiles, setup.frames), program.job(tiles, setup.frames, stop_after=1)]
        self.check_filtered_jobs(setup, frames, program, results)
        for index in range(len(setup.filtered)):
            if index in program.statuses:
                continue
            seen = self.filtered_status(setup, index)
            if seen:
                self.errors.append(f"filtered buffer {index}: status {seen:#010x} for a buffer the abandoned job "
                                   f"left incomplete")
        first = setup.filtered[0]
        if self.memory.region_rewritten(first.address, first.req_count):
            self.errors.append("the blocks of job 0 were written over")
        expected = memory.command_pointer(*setup.filtered_program.blocks[results[1]["placed"][-1].buffer])
        if pointer != expected:
            self.errors.append(f"FILTER_CMDPTR reads {pointer:#x} once inactive, expected {expected:#x}")
        await self.check_filter_counters(setup, program)
        await self.check_counters(0, jobs_done=1, images_written=1, images_dropped=0, frames_dropped=0)
        if self.memory.read_word(setup.image_program.buffer_address(1) + 12):
            self.errors.append("image status written for the abandoned job")

    async def check_killed(self, setup, program, frames, tiles):
        # the kill drops the bursts of job 0 not yet issued and the status words still waiting; the blocks
        # before its last are in memory and right, and job 1 writes nothing
        results = [program.job(tiles, setup.frames, stop_after=tiles - 1)]
        self.check_filtered_jobs(setup, frames, program, results, check_statuses=False)
        statuses = [self.filtered_status(setup, index) for index in range(len(setup.filtered))]
        if any(statuses[1:]):
            self.errors.append(f"filtered status written for a buffer after job 0: {statuses}")
        complete = memory.FilteredProgram(setup.filtered)
        complete.job(tiles, setup.frames)
        if statuses[0] not in (0, complete.statuses[0]):
            self.errors.append(f"filtered buffer 0: status {statuses[0]:#010x}, expected none or "
                               f"{complete.statuses[0]:#010x}")
        first = setup.filtered[0]
        if self.memory.region_rewritten(first.address, first.req_count):
            self.errors.append("the blocks of job 0 were written over")
        for buffer in setup.filtered[1:]:
            if self.memory.region_touched(buffer.address, buffer.req_count):
                self.errors.append(f"filtered buffer at {buffer.address:#x} written by the killed job")
        await self.check_counters(0, jobs_done=1, blocks_written=lambda count: tiles - 1 <= count <= tiles)


@pyuvm.test()
class FilteredClearWhilePreviousDrains(PreviousBlockDrains):
    expected_cycles = 12_400
    action = "clear"


@pyuvm.test()
class FilteredKillWhilePreviousDrains(PreviousBlockDrains):
    expected_cycles = 12_500
    action = "kill"


class PreviousBlockWaitsForLimit(DrainTest):
    # at a write limit of 1 the last burst of job 0 waits in the engine for the held response of the burst before
    # it, so every beat of job 0 is taken and job 1 starts; job 1 is stopped, and the next job resumes the
    # filtered program at the position read back
    action = None
    phase = None

    async def scenario(self):
        setup = drain_setup(self.seed, bus_writes=1)
        tiles = memory.frame_bytes(setup.pixels) // memory.TILE_BYTES
        block = memory.block_bytes(setup.frames)
        last_burst = setup.filtered[0].address + tiles * block - memory.TILE_BYTES
        held = last_burst - memory.TILE_BYTES
        self.memory.slow_down(responses=[(held, last_burst, RESPONSE_STALL)])
        groups = setup.frames + setup.hop
        self.board.stop_after[0] = groups
        await self.start_filtered(setup)

        def reads():
            return self.memory.requests_of(0, write=False, traffic_class=TILE_READ_CLASS)

        # job 0 reads every tile twice, and job 1 once in its Gram phase and again in its projection
        gram = 2 * setup.frames * tiles
        if self.phase == "gram":
            await self.wait_requests(lambda: len(reads()) > gram, "the Gram phase of job 1", step=4)
        else:
            await self.wait_requests(lambda: len(reads()) > gram + setup.frames * tiles, "the projection of job 1",
                                     step=4)
        armed = self.memory.cycle
        jobs_at_stop = await self.host.read_context(0, "JOBS_DONE")
        job_start = reads()[gram].cycle
        if self.action == "clear":
            await self.host.stop(0)
            stopped = self.clears[-1][1]
            phase = self.note_filter_abort("clear", 0, stopped, job_start)
        else:
            phase, stopped = await self.kill(setup, armed, job_start)
        if phase != ("projection" if self.phase == "projection" else "other"):
            self.errors.append(f"{self.action} meant for the {self.phase} of job 1 came in its {phase}")
        if jobs_at_stop != 1:
            self.errors.append(f"JOBS_DONE {jobs_at_stop} when job 1 was stopped, expected 1")
        await self.recover(setup, dead=self.action == "kill", reset_board=False)
        self.memory.slow_down()

        writes = self.filtered_writes(0)
        issued = [r.address for r in writes]
        answers = [cycle for cycle, _ in self.memory.responses_of(0, FILTERED_CLASS)]
        index = issued.index(held) if held in issued else len(answers)
        if index >= len(answers) or answers[index] <= stopped:
            self.errors.append("the last burst of job 0 was not waiting for the held response when job 1 stopped")
        else:
            where = "Gram phase" if phase == "other" else phase
            self.logger.info(f"{self.action} at cycle {stopped} in the {where} of job 1, which started at cycle "
                             f"{job_start}; the burst before the last of job 0 was issued at cycle "
                             f"{writes[index].cycle} and answered at cycle {answers[index]}")

        pointer = await self.host.read_context(0, "FILTER_CMDPTR")
        frames = self.check_frames(setup, allowed_skips=1, required=groups)
        program = memory.FilteredProgram(setup.filtered)
        first = self.first_jobs(program, tiles, setup.frames)
        self.check_filtered_jobs(setup, frames, program, [first])
        before = [self.filtered_status(setup, index) for index in range(len(setup.filtered))]
        for index, word in enumerate(before):
            if word and index not in program.statuses:
                self.errors.append(f"filtered buffer {index}: status {word:#010x}, expected none")
        expected = memory.command_pointer(*setup.filtered_program.blocks[program.next])
        if pointer != expected:
            self.errors.append(f"FILTER_CMDPTR reads {pointer:#x} once inactive, expected {expected:#x}")
        if self.action == "kill":
            await self.check_counters(0, jobs_done=1, blocks_written=lambda count: tiles - 1 <= count <= tiles,
                                      blocks_dropped=0)
        else:
            await self.check_filter_counters(setup, program)
            await self.check_counters(0, jobs_done=1)
        await self.resume(setup, program, pointer, before)

    def first_jobs(self, program, tiles, frames):
        # job 0 and the stopped job 1 in the program model; returns the result of job 0
        if self.action == "kill":
            # the kill drops the last burst of job 0 and the status of buffer 0, which stays current
            first = program.job(tiles, frames, stop_after=tiles - 1)
            program.job(tiles, frames, stop_after=0)
        elif self.phase == "gram":
            # job 1 stops before its filtered start, and job 0 ends once its last burst has left
            first = program.job(tiles, frames)
        else:
            # the first block of job 1 holds the stream until the hold limit cuts the last block of job 0, and
            # is itself cut or dropped before the run clear abandons job 1
            first = program.job(tiles, frames, cut_at=tiles - 1)
            program.job(tiles, frames, cut_at=0, stop_after=1)
        return first

    async def resume(self, setup, program, pointer, before):
        # one more job on new ring and image programs, with FILTER_CMDPTR written back from its read-back; run
        # set restarts the filtered program there, which forgets its earlier drops
        tiles = memory.frame_bytes(setup.pixels) // memory.TILE_BYTES
        blocks = await self.host.read_context(0, "BLOCKS_WRITTEN")
        dropped = await self.host.read_context(0, "BLOCKS_DROPPED")
        images = await self.host.read_context(0, "IMAGES_WRITTEN")
        self.board.reset_state(clear_history=True)
        self.setups.pop(0)
        fresh = drain_setup(self.seed)
        fresh.rebuild_programs(ring_descriptor_offset=0x400, image_descriptor_offset=0xC00,
                               ring_data_offset=0x40000, image_data_offset=0xC0000)
        self.add_context(fresh)
        await self.host.program(fresh)
        await self.host.write_context(0, "FILTER_CMDPTR", pointer)
        self.board.stop_after[0] = fresh.frames
        await self.host.run(0)
        resumed = program.next
        program.restart()
        program.next = resumed
        result = program.job(tiles, fresh.frames)
        await self.wait_frames(fresh, fresh.frames)
        await self.wait_counter(0, "JOBS_DONE", 2)
        await self.wait_written(fresh, images + 1)
        await self.wait_counter(0, "BLOCKS_WRITTEN", blocks + tiles)

        async def status_written():
            return self.filtered_status(setup, resumed) != before[resumed]

        await self.wait_for(status_written, f"the status of filtered buffer {resumed}", 20_000)
        frames = self.check_frames(fresh, required=fresh.frames)
        self.check_filtered_jobs(fresh, frames, program, [dict(result, job=0)])
        for index, word in enumerate(before):
            if index not in program.statuses and self.filtered_status(setup, index) != word:
                self.errors.append(f"filtered buffer {index}: status {self.filtered_status(setup, index):#010x} "
                                   f"after the next job, {word:#010x} before it")
        first = setup.filtered[0]
        if self.memory.region_rewritten(first.address, first.req_count) != (resumed == 0):
            self.errors.append(f"the next job resumed in buffer {resumed}, and buffer 0 was "
                               f"{'not ' if resumed == 0 else ''}written over")
        await self.check_counters(0, jobs_done=2, blocks_written=blocks + tiles, blocks_dropped=dropped)
        outcomes = [memory.image_outcome(fresh.images[0].req_count, fresh.pixels, False)]
        self.check_power_images(fresh, frames, outcomes)
        self.record(f"{self.action} of job 1: FILTER_CMDPTR {pointer:#x}, the next job in buffer {resumed}")


@pyuvm.test()
class FilteredKillWhilePreviousWaitsForLimit(PreviousBlockWaitsForLimit):
    action = "kill"
    phase = "projection"


@pyuvm.test()
class FilteredGramClearWhilePreviousWaitsForLimit(PreviousBlockWaitsForLimit):
    action = "clear"
    phase = "gram"


@pyuvm.test()
class FilteredClearWhilePreviousWaitsForLimit(PreviousBlockWaitsForLimit):
    action = "clear"
    phase = "projection"
