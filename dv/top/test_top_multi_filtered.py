import numpy as np
import pyuvm
from cocotb.triggers import ClockCycles

from filtered import (LATENCY_CYCLES, LATENCY_PROBABILITY, TILE_READ_CLASS, FilteredMixin, rebuild_images, scene_shift,
                      with_filter)
from regmap import DEAD_BIT, EVENT_DATA_READ, EVENT_DATA_WRITE, IRQ_DEAD
from scene import ContextSetup, Scene
from tb import TopTest
from ysr_model import memory, svd

QUIET = 1

# the quiet context's blood ranks 1 to 3 lie 7 to 13 dB below the clutter, far above the eigensolver's bound
CLUTTER_TO_BLOOD_DB = 10.0
CLUTTER_AMPLITUDE = 2500.0

# one 256-byte burst per 64 cycles at the frame pace of one beat in 16 cycles
BURST_PACE_CYCLES = 64
SINGLE_PRECISION_UNIT = 2.0 ** -24
RANK_MARGIN_DB = 10.0


@pyuvm.test()
class FilteredIsolationBacklog(FilteredMixin, TopTest):
    # the quiet context writes its filtered ensemble and velocity with few selected ranks and a low write limit,
    # beside backlogged contexts; everything it writes must equal its solo run
    expected_cycles = 163_000
    seed = 31
    jobs = 2

    def quiet(self, relocated=False):
        setup = ContextSetup(QUIET, frames=16, hop=16, lo=1, hi=4, ring_frames=32, bus_writes=2)
        if relocated:
            setup.rebuild_programs(ring_descriptor_offset=0x400, image_descriptor_offset=0xC00,
                                   ring_data_offset=0x40000, image_data_offset=0xC0000)
        scene = Scene(self.seed, setup, clutter_to_blood_db=CLUTTER_TO_BLOOD_DB, clutter_amplitude=CLUTTER_AMPLITUDE)
        with_filter(setup, shift=scene_shift(scene, setup), buffers=self.jobs, buffer_blocks=4, block=2,
                    relocated=relocated)
        return setup, scene

    def check_rank_margin(self, setup, ensemble, number):
        # the selected eigenvalues and the gaps at the cutoffs must stand clear of the eigensolver's error bound,
        # or no design could hold the filtered ensemble to the float64 chain
        values, _ = svd.eigen_decomposition(ensemble)
        size = setup.frames + setup.frames % 2
        bound = 8 * setup.sweeps * size * SINGLE_PRECISION_UNIT * values[0]
        gaps = [values[setup.lo - 1] - values[setup.lo]] if setup.lo else []
        if setup.hi < setup.frames:
            gaps.append(values[setup.hi - 1] - values[setup.hi])
        margin = 10 * np.log10(min([values[setup.hi - 1]] + gaps) / bound)
        if margin < RANK_MARGIN_DB:
            self.errors.append(f"context {setup.ctx} job {number}: the selected ranks stand {margin:.1f} dB clear "
                               f"of the eigensolver's bound, {RANK_MARGIN_DB} dB needed")
        levels = [round(float(10 * np.log10(value / values[0])), 1) for value in values]
        text = f"job {number} ranks {setup.lo} to {setup.hi - 1} at {levels[setup.lo:setup.hi]} dB"
        if setup.hi < setup.frames:
            text += f" and rank {setup.hi} at {levels[setup.hi]} dB"
        return text + f", {margin:.1f} dB clear of the bound at {10 * np.log10(bound / values[0]):.1f} dB"

    def answer_times(self, ctx, since):
        # cycles from each write request of the context to its response, which come in request order per ID;
        # a request still unanswered counts with its age
        issued = {}
        for request in self.memory.requests_of(ctx, write=True):
            if request.cycle >= since:
                issued.setdefault(request.ident, []).append(request.cycle)
        times = []
        for cycle, ident, _ in self.memory.write_responses:
            if cycle < since or ident >> 3 != ctx:
                continue
            if not issued.get(ident):
                self.errors.append(f"context {ctx}: write response of ID {ident:#x} at cycle {cycle} with no request")
                continue
            times.append(cycle - issued[ident].pop(0))
        times += [self.memory.cycle - cycle for queue in issued.values() for cycle in queue]
        return times

    async def quiet_run(self, setup, since):
        tiles = memory.frame_bytes(setup.pixels) // memory.TILE_BYTES
        groups = setup.frames + (self.jobs - 1) * setup.hop
        self.board.stop_after[QUIET] = groups
        await self.wait_frames(setup, groups, cycles=600_000)
        await self.wait_counter(QUIET, "JOBS_DONE", self.jobs, cycles=600_000, step=256)

        # JOBS_DONE counts a job when its image is handed over, IMAGES_WRITTEN once the image's status is answered
        await self.wait_counter(QUIET, "IMAGES_WRITTEN", self.jobs, cycles=100_000, step=64)

        async def settled():
            done = await self.host.read_context(QUIET, "BLOCKS_WRITTEN")
            return done + await self.host.read_context(QUIET, "BLOCKS_DROPPED") >= self.jobs * tiles

        await self.wait_for(settled, "the quiet context's blocks", 100_000, step=128)
        program = memory.FilteredProgram(setup.filtered)
        results = [program.job(tiles, setup.frames) for _ in range(self.jobs)]

        async def statuses_written():
            return all(self.filtered_status(setup, index) for index in program.statuses)

        await self.wait_for(statuses_written, "the quiet context's filtered statuses", 100_000, step=64)

        times = self.answer_times(QUIET, since)
        bound = max(1, setup.bus_writes) * BURST_PACE_CYCLES
        if not times:
            self.errors.append(f"context {QUIET}: no write answered")
        elif max(times) > bound:
            late = len([time for time in times if time > bound])
            self.errors.append(f"host memory too slow for the test: {late} of {len(times)} writes of context "
                               f"{QUIET} answered after more than {bound} cycles, the longest after {max(times)}")

        frames = self.check_frames(setup, required=groups)
        figures = self.check_filtered_jobs(setup, frames, program, results)
        phases = []
        margins = []
        for number in range(self.jobs):
            ensemble = np.stack(frames[number * setup.hop:number * setup.hop + setup.frames])
            margins.append(self.check_rank_margin(setup, ensemble, number))
            written = self.job_samples(setup, results[number]["placed"], program)
            phases.append(self.check_velocity(setup, number, ensemble, written))
        await self.check_counters(QUIET, blocks_dropped=0, frames_dropped=0, images_dropped=0,
                                  images_written=self.jobs, blocks_written=program.blocks_written)
        stored = dict(frames=frames[:groups])
        image_size = memory.frame_bytes(setup.pixels) + memory.velocity_bytes(setup.pixels)
        stored["images"] = [self.memory.read_bytes(buffer.address, image_size) for buffer in setup.images[:self.jobs]]
        stored["filtered"] = [self.memory.read_bytes(buffer.address, buffer.req_count) for buffer in setup.filtered]
        stored["statuses"] = [self.filtered_status(setup, index) for index in range(len(setup.filtered))]
        rms = [round(figure.get("rms", float("nan")) / np.pi * 256, 3) for figure in phases]
        summary = (f"filtered NRMSE {[round(e, 1) for e in figures if e is not None]} dB, phase {rms} x 2^-8 pi RMS "
                   f"and within {[figure.get('lsb') for figure in phases]} LSB of the written samples, writes "
                   f"answered within {max(times, default=0)} cycles (bound {bound}), BLOCKS_DROPPED "
                   f"{await self.host.read_context(QUIET, 'BLOCKS_DROPPED')}; " + "; ".join(margins))
        return stored, summary

    async def scenario(self):
        self.memory.set_latency(0.3, 12)
        alone, scene = self.quiet()
        since = self.memory.cycle
        await self.start_filtered(alone, scene)
        solo, summary = await self.quiet_run(alone, since)
        self.logger.info(f"solo run: {summary}")
        await self.host.stop(QUIET)
        await self.reset()
        self.board.reset_state(clear_history=True)
        self.board.stop_after.clear()
        self.setups.clear()

        quiet, scene = self.quiet(relocated=True)
        others = [ContextSetup(2), ContextSetup(3, frames=8, hop=4, hi=8, ring_frames=12)]
        busy = ContextSetup(4)
        with_filter(busy, shift=scene_shift(Scene(self.seed, busy), busy), buffers=8)
        since = self.memory.cycle
        for setup in [busy] + others:
            if setup is busy:
                await self.start_filtered(setup)
            else:
                await self.start_context(setup)
        await self.start_filtered(quiet, scene)
        shared, summary = await self.quiet_run(quiet, since)
        self.logger.info(f"beside the other contexts: {summary}")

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
    expected_cycles = 58_100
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
        late = self.memory.presented_after(ctx, seen_at)
        if late:
            self.errors.append(f"kill in the {where}: {len(late)} bus requests presented by the dead context, first {late[0]}")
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
        self.memory.set_latency(LATENCY_PROBABILITY, LATENCY_CYCLES)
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
        program = memory.FilteredProgram(neighbour.filtered)
        results = [program.job(tiles, neighbour.frames) for _ in range(jobs)]
        await self.wait_written(neighbour, jobs, program)

        frames = self.check_frames(neighbour, required=groups)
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
