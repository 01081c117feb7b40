import cocotb
import numpy as np
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

from filtered import (FILTERED_CLASS, IRQ_VELOCITY_SKIPPED, LATENCY_CYCLES, LATENCY_PROBABILITY, FilteredMixin,
                      cover_filter_drop, rebuild_images, scene_shift, with_filter)
from regmap import DEAD_BIT, EVENT_DATA_READ, EVENT_DATA_WRITE, EVENT_WINDOW, REGMAP
from scene import ContextSetup, Scene
from tb import NRMSE_LIMIT_DB, TopTest
from ysr_model import memory, svd


class FilteredTopTest(FilteredMixin, TopTest):
    def filtered_setup(self, ctx=0, lo=1, hi=8, frames=8, hop=8, relocated=False, **options):
        setup = ContextSetup(ctx, frames=frames, hop=hop, lo=lo, hi=hi, ring_frames=2 * frames)
        if relocated:
            setup.rebuild_programs(ring_descriptor_offset=0x400, image_descriptor_offset=0xC00,
                                   ring_data_offset=0x40000, image_data_offset=0xC0000)
        options.setdefault("shift", scene_shift(Scene(self.seed, setup), setup))
        return with_filter(setup, relocated=relocated, **options)

    @property
    def tiles(self):
        return memory.frame_bytes(self.setups[0].pixels) // memory.TILE_BYTES

    async def run_jobs(self, setup, jobs):
        # acquire exactly the groups of the given jobs on the random-latency memory, and wait until their images,
        # blocks and filtered statuses are all in memory
        tiles = memory.frame_bytes(setup.pixels) // memory.TILE_BYTES
        groups = setup.frames + (jobs - 1) * setup.hop
        self.memory.set_latency(LATENCY_PROBABILITY, LATENCY_CYCLES)
        self.board.stop_after[setup.ctx] = groups
        await self.start_filtered(setup)
        await self.wait_frames(setup, groups)
        await self.wait_counter(setup.ctx, "JOBS_DONE", jobs)
        program = memory.FilteredProgram(setup.filtered)
        for _ in range(jobs):
            program.job(tiles, setup.frames)
        await self.wait_written(setup, jobs, program)
        return self.check_frames(setup, required=groups)

    def check_power_images(self, setup, frames, outcomes):
        # outcomes: per image buffer, the model's outcome; the power image of every written one against float64
        figures = []
        for number, outcome in enumerate(outcomes):
            seen = self.memory.read_word(setup.image_program.buffer_address(number) + 12)
            if seen != outcome["status"]:
                self.errors.append(f"context {setup.ctx} image buffer {number}: status {seen:#010x}, expected "
                                   f"{outcome['status']:#010x}")
            if outcome["kind"] == "dropped":
                continue
            data = self.memory.read_bytes(setup.images[number].address, memory.image_bytes(setup.pixels))
            image = memory.unpack_image(data, setup.pixels)
            ensemble = np.stack(frames[number * setup.hop:number * setup.hop + setup.frames])
            error = svd.nrmse_db(image, svd.power_doppler_reference(ensemble, setup.lo, setup.hi))
            figures.append(error)
            if error > NRMSE_LIMIT_DB:
                self.errors.append(f"context {setup.ctx} image {number}: NRMSE {error:.1f} dB")
        return figures

    def check_velocities(self, setup, frames, jobs, program=None, results=None, skip=()):
        figures = []
        for number in range(jobs):
            if number in skip:
                continue
            ensemble = np.stack(frames[number * setup.hop:number * setup.hop + setup.frames])
            written = None
            if results is not None and len(results[number]["placed"]) == memory.frame_bytes(setup.pixels) // 256:
                written = self.job_samples(setup, results[number]["placed"], program)
            figures.append(self.check_velocity(setup, number, ensemble, written))
        return figures

    async def recover(self, setup, dead=False, reset_board=True):
        # release the board at the stop, because a grant presented before it stays up until it is taken; a
        # context stopped already is not stopped again, which would count as a second run clear
        if (await self.host.control(setup.ctx))["run"]:
            await self.host.stop(setup.ctx)
        self.board.hold = False
        self.board.stop_after.clear()

        async def inactive():
            return not (await self.host.control(setup.ctx))["active"]

        await self.wait_for(inactive, f"context {setup.ctx} inactive", 100_000, step=64)
        if dead:
            await self.host.write_context(setup.ctx, "CONTROL_CLEAR", DEAD_BIT)
        self.memory.error_ranges.clear()
        if reset_board:
            self.board.reset_state(clear_history=True)

    def record(self, text):
        self.logger.info(text)


@pyuvm.test()
class FilteredEndToEnd(FilteredTopTest):
    expected_cycles = 20_700

    async def scenario(self):
        setup = self.filtered_setup()
        frames = await self.run_jobs(setup, jobs=2)
        program = memory.FilteredProgram(setup.filtered)
        results = [program.job(self.tiles, setup.frames) for _ in range(2)]
        errors = self.check_filtered_jobs(setup, frames, program, results)
        outcomes = [memory.image_outcome(buffer.req_count, setup.pixels, True) for buffer in setup.images[:2]]
        self.check_power_images(setup, frames, outcomes)
        phases = self.check_velocities(setup, frames, 2, program, results)
        await self.check_filter_counters(setup, program)
        self.record(f"filtered NRMSE {[round(e, 1) for e in errors]} dB, velocity {phases}")


@pyuvm.test()
class FilteredProgramEndsMidJob(FilteredTopTest):
    expected_cycles = 27_500

    # one buffer holds two of the four blocks; a wake after the first drop serves the next job from tile 0
    async def scenario(self):
        setup = self.filtered_setup(sizes=[2 * memory.block_bytes(8)], block=1)
        groups = setup.frames + 2 * setup.hop
        self.memory.set_latency(LATENCY_PROBABILITY, LATENCY_CYCLES)
        self.board.stop_after[0] = groups
        await self.start_filtered(setup)
        await self.wait_counter(0, "BLOCKS_DROPPED", 1, step=16)
        dropped_at_wake = await self.host.read_context(0, "BLOCKS_DROPPED")
        jobs_at_wake = await self.host.read_context(0, "JOBS_DONE")
        extra = [memory.Buffer(setup.base + 0x30000, 4 * memory.block_bytes(8), True)]
        self.memory.write_bytes(extra[0].address, bytes(extra[0].req_count))
        branch_address, branch = memory.append_block(setup.filtered_program, setup.base + 0x12400, extra)
        self.memory.write_bytes(setup.base + 0x12400, setup.filtered_program.image[setup.base + 0x12400])
        self.memory.write_bytes(branch_address, branch.to_bytes(4, "little"))
        await self.host.wake(0)
        if jobs_at_wake > 1:
            self.errors.append(f"the wake came after {jobs_at_wake} jobs, the test needs it before job 1")

        program = memory.FilteredProgram(setup.filtered)
        results = [program.job(self.tiles, setup.frames)]
        program.append(extra, dropping=True)
        results += [program.job(self.tiles, setup.frames) for _ in range(2)]
        await self.wait_frames(setup, groups)
        await self.wait_counter(0, "JOBS_DONE", 3)
        await self.wait_written(setup, 3, program)
        frames = self.check_frames(setup, required=groups)

        if [p.tile for p in results[1]["placed"]] != list(range(self.tiles)):
            self.errors.append("model placement of job 1 is not tiles 0 to 3 in the new buffer")
        self.check_filtered_jobs(setup, frames, program, results)
        outcomes = [memory.image_outcome(buffer.req_count, setup.pixels, True) for buffer in setup.images[:3]]
        self.check_power_images(setup, frames, outcomes)
        self.check_velocities(setup, frames, 3, program, results)
        await self.check_filter_counters(setup, program)
        await self.check_counters(0, images_written=3, images_dropped=0, frames_dropped=0)
        cover_filter_drop("program_ended")
        self.record(f"wake with {dropped_at_wake} blocks dropped and {jobs_at_wake} jobs done; "
                    f"{program.blocks_written} written, {program.blocks_dropped} dropped")


@pyuvm.test()
class FilteredStalePrefetchWake(FilteredTopTest):
    expected_cycles = 20_700

    # the program holds one job's buffer and has read its end before the next block is appended
    async def scenario(self):
        setup = self.filtered_setup(sizes=[4 * memory.block_bytes(8)], block=1)
        groups = setup.frames + setup.hop
        self.memory.set_latency(LATENCY_PROBABILITY, LATENCY_CYCLES)
        self.board.stop_after[0] = groups
        await self.start_filtered(setup)
        await self.wait_requests(lambda: self.filtered_writes(0), "the first filtered write")
        if await self.host.read_context(0, "JOBS_DONE"):
            self.errors.append("job 0 finished before the append, the test needs it under way")
        extra = [memory.Buffer(setup.base + 0x30000, 4 * memory.block_bytes(8), True)]
        self.memory.write_bytes(extra[0].address, bytes(extra[0].req_count))
        branch_address, branch = memory.append_block(setup.filtered_program, setup.base + 0x12400, extra)
        self.memory.write_bytes(setup.base + 0x12400, setup.filtered_program.image[setup.base + 0x12400])
        self.memory.write_bytes(branch_address, branch.to_bytes(4, "little"))
        await self.host.wake(0)

        program = memory.FilteredProgram(setup.filtered + extra)
        results = [program.job(self.tiles, setup.frames) for _ in range(2)]
        await self.wait_frames(setup, groups)
        await self.wait_counter(0, "JOBS_DONE", 2)
        await self.wait_written(setup, 2, program)
        frames = self.check_frames(setup, required=groups)
        self.check_filtered_jobs(setup, frames, program, results)
        self.check_velocities(setup, frames, 2, program, results)
        await self.check_filter_counters(setup, program)


@pyuvm.test()
class FilteredSmallBuffer(FilteredTopTest):
    expected_cycles = 20_700

    # the first buffer cannot hold one block and is retired empty; all N ranks are selected
    async def scenario(self):
        setup = self.filtered_setup(lo=0, hi=8, sizes=[1024, 4 * memory.block_bytes(8), 4 * memory.block_bytes(8)])
        frames = await self.run_jobs(setup, jobs=2)
        program = memory.FilteredProgram(setup.filtered)
        results = [program.job(self.tiles, setup.frames) for _ in range(2)]
        if program.statuses.get(0) != 1024:
            self.errors.append(f"model status of the small buffer {program.statuses.get(0)}")
        self.check_filtered_jobs(setup, frames, program, results)
        self.check_velocities(setup, frames, 2, program, results)
        await self.check_filter_counters(setup, program)
        cover_filter_drop("small_buffer")


@pyuvm.test()
class FilteredSingleRank(FilteredTopTest):
    expected_cycles = 13_900

    # K = 1 on the dominant clutter component, whose eigenvalue stands far from the rest
    async def scenario(self):
        setup = self.filtered_setup(lo=0, hi=1)
        frames = await self.run_jobs(setup, jobs=1)
        program = memory.FilteredProgram(setup.filtered)
        results = [program.job(self.tiles, setup.frames)]
        self.check_filtered_jobs(setup, frames, program, results)
        self.check_velocities(setup, frames, 1, program, results)
        await self.check_filter_counters(setup, program)


@pyuvm.test()
class FilteredEnsembleOnly(FilteredTopTest):
    expected_cycles = 20_500

    # the image buffers keep room for a velocity image, which must stay unwritten with FILTER.VELOCITY clear
    async def scenario(self):
        setup = self.filtered_setup(ensemble=True, velocity=False)
        power = memory.image_bytes(setup.pixels)
        speed = memory.velocity_bytes(setup.pixels)
        rebuild_images(setup, speed)
        frames = await self.run_jobs(setup, jobs=2)

        program = memory.FilteredProgram(setup.filtered)
        results = [program.job(self.tiles, setup.frames) for _ in range(2)]
        errors = self.check_filtered_jobs(setup, frames, program, results)
        outcomes = [memory.image_outcome(buffer.req_count, setup.pixels, False) for buffer in setup.images[:2]]
        self.check_power_images(setup, frames, outcomes)
        for number in range(2):
            if self.memory.region_touched(setup.images[number].address + power, speed):
                self.errors.append(f"image buffer {number}: written behind the power image with FILTER.VELOCITY "
                                   f"clear")
        await self.check_filter_counters(setup, program)
        await self.check_counters(0, images_written=2, images_dropped=0, frames_dropped=0, jobs_done=2)
        self.record(f"filtered NRMSE {[round(e, 1) for e in errors if e is not None]} dB, "
                    f"{program.blocks_written} blocks written")


@pyuvm.test()
class VelocitySkipped(FilteredTopTest):
    expected_cycles = 27_600

    # velocity only; the second image buffer holds the power image and no velocity image
    async def scenario(self):
        setup = self.filtered_setup(lo=0, hi=8, ensemble=False, velocity=True)
        power = memory.image_bytes(setup.pixels)
        speed = memory.velocity_bytes(setup.pixels)
        rebuild_images(setup, 0, sizes=[power + speed, power, power + speed + 256])
        frames = await self.run_jobs(setup, jobs=3)
        outcomes = [memory.image_outcome(buffer.req_count, setup.pixels, True) for buffer in setup.images[:3]]
        if not outcomes[1]["skipped"]:
            self.errors.append("model outcome of the power-only buffer is not a skip")
        self.check_power_images(setup, frames, outcomes)
        self.check_velocities(setup, frames, 3, skip=(1,))
        beyond = setup.images[1].address + power
        if any(self.memory.read_bytes(beyond, speed)) or self.memory.region_rewritten(setup.images[1].address, power):
            self.errors.append("the skipped velocity image was written behind the power-only buffer")
        await self.check_counters(0, velocities_skipped=1, images_written=3, images_dropped=0, blocks_written=0,
                                  blocks_dropped=0)
        cause = await self.host.read_context(0, "IRQ_CAUSE")
        if not cause & IRQ_VELOCITY_SKIPPED:
            self.errors.append(f"velocity-skipped cause not raised: IRQ_CAUSE {cause:#x}")
        if any(self.memory.requests_of(0, traffic_class=FILTERED_CLASS)):
            self.errors.append("filtered writes with FILTER.ENSEMBLE clear")
        cover_filter_drop("velocity_skip")


class FilteredFault(FilteredTopTest):
    async def fault_and_recover(self, setup, event, groups):
        self.board.stop_after[0] = groups
        await self.start_filtered(setup)

        async def dead():
            return (await self.host.control(0))["dead"]

        await self.wait_for(dead, "context 0 dead", 300_000, step=64)
        seen_at = self.memory.cycle
        state = await self.host.control(0)
        self.note_kill(0, state["event"])
        self.note_filter_abort("kill", 0, self.kills[-1][2])
        if state["event"] != event:
            self.errors.append(f"event {state['event']:#x}, expected {event:#x}")
        await ClockCycles(self.dut.clk, 2000)
        late = self.memory.presented_after(0, seen_at)
        if late:
            self.errors.append(f"{len(late)} bus requests presented by the dead context, first {late[0]}")
        await self.recover(setup, dead=True)
        if (await self.host.control(0))["dead"]:
            self.errors.append("dead not cleared")


@pyuvm.test()
class FilteredWriteError(FilteredFault):
    expected_cycles = 14_400

    async def scenario(self):
        setup = self.filtered_setup()
        first = setup.filtered[0]
        block = memory.block_bytes(setup.frames)
        self.memory.error_ranges.append((first.address + block, first.address + 2 * block, "write"))
        await self.fault_and_recover(setup, EVENT_DATA_WRITE, setup.frames)
        statuses = [self.filtered_status(setup, k) for k in range(len(setup.filtered))]
        if any(statuses):
            self.errors.append(f"status written for a buffer the killed job left incomplete: {statuses}")


@pyuvm.test()
class FilteredWindowViolation(FilteredFault):
    expected_cycles = 20_500

    async def scenario(self):
        setup = self.filtered_setup(sizes=[4 * memory.block_bytes(8)] * 2, block=2)
        setup.filtered[1].address = setup.limit
        split = memory.block_split(len(setup.filtered), 2)
        setup.filtered_program = memory.build_program(setup.filtered, [setup.base + 0x12000], split)
        await self.fault_and_recover(setup, EVENT_WINDOW, setup.frames + setup.hop)
        program = memory.FilteredProgram(setup.filtered[:1])
        program.job(self.tiles, setup.frames)
        seen = self.filtered_status(setup, 0)
        if seen != program.statuses[0]:
            self.errors.append(f"buffer 0 status {seen:#x}, expected {program.statuses[0]:#x}")


@pyuvm.test()
class FilteredAbortPoints(FilteredTopTest):
    expected_cycles = 64_100

    # run clear and kill in the projection and in the reconstruction, each followed by a clean restart
    async def scenario(self):
        tiles = None
        for action, where in (("clear", "projection"), ("clear", "reconstruction"), ("kill", "projection"),
                              ("kill", "reconstruction")):
            setup = self.filtered_setup()
            tiles = memory.frame_bytes(setup.pixels) // memory.TILE_BYTES
            self.board.stop_after[0] = setup.frames + setup.hop
            since = self.memory.cycle
            await self.start_filtered(setup)

            def reads():
                return len([r for r in self.memory.requests_of(0, write=False, traffic_class=3) if r.cycle >= since])

            if where == "projection":
                await self.wait_requests(lambda: reads() > setup.frames * tiles and not self.filtered_writes(0, since),
                                         "the projection of job 0")
            else:
                await self.wait_requests(lambda: self.filtered_writes(0, since), "the first filtered write")
            armed = self.memory.cycle
            if action == "clear":
                await self.host.stop(0)
                phase = self.note_filter_abort("clear", 0, self.clears[-1][1], since)
            elif where == "projection":
                ring = setup.ring[0].address
                self.memory.error_ranges.append((ring, ring + len(setup.ring) * setup.ring[0].req_count, "read"))
            else:
                self.memory.error_ranges.append((setup.filtered[0].address, setup.filtered[-1].address
                                                 + setup.filtered[-1].req_count, "write"))
            if action == "kill":
                async def dead():
                    return (await self.host.control(0))["dead"]

                await self.wait_for(dead, "context 0 dead", 50_000, step=16)
                state = await self.host.control(0)
                self.note_kill(0, state["event"], armed)
                phase = self.note_filter_abort("kill", 0, self.kills[-1][2], since)
                expected = EVENT_DATA_READ if where == "projection" else EVENT_DATA_WRITE
                if state["event"] != expected:
                    self.errors.append(f"kill in {where}: event {state['event']:#x}, expected {expected:#x}")
            if phase != where:
                self.errors.append(f"{action} meant for the {where} came in the {phase}")

            # the frame check needs this round's grants, which the board reset moves to its history
            await self.recover(setup, dead=action == "kill", reset_board=False)
            if await self.host.read_context(0, "JOBS_DONE") and where == "projection":
                self.errors.append(f"{action} in projection: the job completed")
            statuses = [self.filtered_status(setup, k) for k in range(len(setup.filtered))]
            if any(statuses):
                self.errors.append(f"{action} in {where}: filtered status written {statuses}")
            if self.image_status(setup, 0).complete:
                self.errors.append(f"{action} in {where}: image status written")
            block = memory.block_bytes(setup.frames)
            written = 0
            while written < tiles and self.memory.region_written(setup.filtered[0].address + written * block, block):
                written += 1
            if action == "clear":
                # the tile in use ends with its block, and the blocks written stay and are right
                frames = self.check_frames(setup, required=setup.frames)
                program = memory.FilteredProgram(setup.filtered)
                result = program.job(tiles, setup.frames, stop_after=written)
                if written < 1:
                    self.errors.append(f"run clear in {where}: no block written before the job was abandoned")
                self.check_filtered_jobs(setup, frames, program, [result], check_statuses=False)
            self.board.reset_state(clear_history=True)
            self.record(f"{action} in {where} (seen in {phase}): {written} blocks written")
            self.setups.pop(0)

        setup = self.filtered_setup(relocated=True)
        frames = await self.run_jobs(setup, jobs=1)
        program = memory.FilteredProgram(setup.filtered)
        results = [program.job(tiles, setup.frames)]
        self.check_filtered_jobs(setup, frames, program, results)
        self.check_velocities(setup, frames, 1, program, results)


@pyuvm.test()
class FilteredResetInReconstruction(FilteredTopTest):
    expected_cycles = 25_400

    async def scenario(self):
        setup = self.filtered_setup()
        self.board.stop_after[0] = setup.frames
        await self.start_filtered(setup)
        await self.wait_requests(lambda: self.filtered_writes(0), "the first filtered write")
        self.dut.rst_n.value = 0
        for _ in range(6):
            await RisingEdge(self.dut.clk)
            for name in ("m_axi_awvalid", "m_axi_wvalid", "m_axi_arvalid", "s_axil_rvalid", "s_axil_bvalid"):
                if str(getattr(self.dut, name).value) != "0":
                    self.errors.append(f"{name} = {getattr(self.dut, name).value} while rst_n is low")
        self.board.reset_state(clear_history=True)
        self.board.stop_after.clear()
        self.dut.rst_n.value = 1
        read = cocotb.start_soon(self.host.read_context(0, "FILTER"))
        if await read != 0:
            self.errors.append("FILTER read in the first cycle after reset is not 0")
        for name in ("FILTER_CMDPTR", "BLOCKS_WRITTEN", "BLOCKS_DROPPED", "VELOCITIES_SKIPPED"):
            value = await self.host.read_context(0, name)
            if value != REGMAP.context[name].reset:
                self.errors.append(f"{name} = {value:#x} after reset")
        self.setups.pop(0)

        fresh = self.filtered_setup(relocated=True)
        frames = await self.run_jobs(fresh, jobs=1)
        program = memory.FilteredProgram(fresh.filtered)
        results = [program.job(self.tiles, fresh.frames)]
        self.check_filtered_jobs(fresh, frames, program, results)
        self.check_velocities(fresh, frames, 1, program, results)
        await self.check_filter_counters(fresh, program)

