import random

import pyuvm
from cocotb.regression import Test, TestGenerator
from cocotb.triggers import ClockCycles, FallingEdge

from regmap import (DEAD_BIT, EVENT_DATA_READ, EVENT_DATA_WRITE, EVENT_WINDOW, IRQ_DEAD, IRQ_IMAGE_DONE,
                    IRQ_RUN_REFUSED, IRQ_STOPPED, RUN_BIT)
import test_targets_ci
from scene import ContextSetup
from targets import Flood, StreamStall, TargetTest, small_acq, user_of
from tb import cover_scenario
import test_targets_faults_filtered
from ysr_model import memory

STOP_ALLOWANCE = 20_000
REFUSE_RING = 1 << 0


def relocate(setup):
    setup.rebuild_programs(ring_descriptor_offset=0x400, image_descriptor_offset=0xC00,
                           ring_data_offset=0x40000, image_data_offset=0xC0000)
    return setup


def tiles_of(setup):
    return memory.frame_bytes(setup.pixels) // memory.TILE_BYTES


def rebuild_ring_program(setup):
    sizes = memory.block_split(setup.ring_buffers, setup.ring_block)
    setup.ring_program = memory.build_program(setup.ring, [setup.base + 0x80 * k for k in range(len(sizes))], sizes)


class FaultTest(TargetTest):
    async def wait_dead(self, ctx, cycles=300_000):
        async def dead():
            return (await self.host.control(ctx))["dead"]

        await self.wait_for(dead, f"context {ctx} dead", cycles, step=64)
        return self.memory.cycle

    async def check_dead(self, ctx, event):
        state = await self.host.control(ctx)
        self.note_kill(ctx, state["event"])
        if not state["dead"] or state["event"] != event:
            self.errors.append(f"context {ctx} control {state['raw']:#x}, expected dead with event {event:#x}")

    def check_quiet_after(self, ctx, cycle):
        late = self.memory.presented_after(ctx, cycle)
        if late:
            self.errors.append(f"context {ctx} presented {len(late)} bus requests after it was seen dead, "
                               f"first {late[0]}")

    async def stop_within(self, ctx, allowance):
        start = self.memory.cycle
        await self.host.stop(ctx)

        async def inactive():
            return not (await self.host.control(ctx))["active"]

        await self.wait_for(inactive, f"context {ctx} inactive", allowance + 10_000, step=32)
        elapsed = self.memory.cycle - start
        self.record(f"context {ctx}: ACTIVE cleared {elapsed} cycles after run clear, allowance {allowance}")
        if elapsed > allowance:
            self.errors.append(f"context {ctx} ACTIVE cleared {elapsed} cycles after run clear, allowance {allowance}")
        return elapsed

    async def recover(self, ctx):
        await self.host.write_context(ctx, "CONTROL_CLEAR", DEAD_BIT)
        state = await self.host.control(ctx)
        if state["dead"] or state["run"] or state["active"]:
            self.errors.append(f"context {ctx} control {state['raw']:#x} after dead clear")

    async def check_neighbour(self, setup, groups, images):
        await self.wait_frames(setup, groups, cycles=400_000)
        await self.wait_images(setup, images, cycles=400_000)
        frames = self.check_frames(setup, required=groups)
        self.check_images(setup, frames, required=images)
        state = await self.host.control(setup.ctx)
        if state["dead"] or not state["run"]:
            self.errors.append(f"neighbour context {setup.ctx} control {state['raw']:#x}")
        await self.check_counters(setup.ctx, firings_lost=0, packets_discarded=0, frames_dropped=0)


@pyuvm.test()
class IsolationTargets(FaultTest):
    expected_cycles = 70_000
    groups = 12
    images = 2
    flood_every = 700

    def victims(self):
        first = ContextSetup(0, frames=8, hop=4, hi=8, ring_frames=12)
        second = ContextSetup(1, small_acq(16, 8, 2, channels=32), frames=8, hop=4, hi=8, ring_frames=16)
        return [first, second]

    async def solo(self, setup):
        self.board.stop_after[setup.ctx] = self.groups
        await self.start_context(setup)
        await self.wait_frames(setup, self.groups)
        await self.wait_images(setup, self.images)
        frames = self.check_frames(setup, required=self.groups)
        self.check_images(setup, frames, required=self.images)
        size = memory.frame_bytes(setup.pixels)
        frame_bytes = [self.memory.read_bytes(setup.frame_address(k), size) for k in range(self.groups)]
        image_bytes = [self.memory.read_bytes(setup.images[k].address, memory.image_bytes(setup.pixels))
                       for k in range(self.images)]
        await self.host.stop(setup.ctx)
        await self.reset()
        self.board.reset_state(clear_history=True)
        self.board.stop_after.clear()
        return frame_bytes, image_bytes

    async def scenario(self):
        cover_scenario("isolation_flood")
        cover_scenario("isolation_kill")
        alone = {}
        for setup in self.victims():
            alone[setup.ctx] = await self.solo(setup)

        victims = [relocate(setup) for setup in self.victims()]
        flooded = ContextSetup(2, frames=8, hop=8, hi=8, ring_frames=16)
        erring = ContextSetup(3, frames=8, hop=8, hi=8, ring_frames=16)
        windowed = ContextSetup(4, frames=8, hop=8, hi=8, ring_frames=16)
        windowed.ring[2].address = windowed.limit + 0x1000
        rebuild_ring_program(windowed)
        bad = erring.ring[1]
        self.memory.error_ranges.append((bad.address, bad.address + bad.req_count, "write"))

        flood = Flood(self.dut, self.board.source, [user_of(2, 9), user_of(6, 0)], self.flood_every,
                      random.Random(self.seed))
        await self.start_all(victims + [flooded, windowed, erring])
        flood.start()

        await self.wait_dead(3)
        await self.wait_dead(4)
        for setup in victims:
            await self.wait_frames(setup, self.groups, cycles=600_000)
            await self.wait_images(setup, self.images, cycles=600_000)
        flood.running = False
        await self.board.source.wait()
        await ClockCycles(self.dut.clk, 500)

        # victims against their solo runs
        for setup in victims:
            frame_bytes, image_bytes = alone[setup.ctx]
            size = memory.frame_bytes(setup.pixels)
            for number, expected in enumerate(frame_bytes):
                if self.memory.read_bytes(setup.frame_address(number), size) != expected:
                    self.errors.append(f"context {setup.ctx} frame {number} differs from its solo run")
            for number, expected in enumerate(image_bytes):
                if self.memory.read_bytes(setup.images[number].address, len(expected)) != expected:
                    self.errors.append(f"context {setup.ctx} image {number} differs from its solo run")
            state = await self.host.control(setup.ctx)
            if state["dead"]:
                self.errors.append(f"victim context {setup.ctx} died")
            await self.check_counters(setup.ctx, firings_lost=0, packets_discarded=0, frames_dropped=0)
        self.record(f"victims 0 and 1: {self.groups} frames and {self.images} images each compared with the solo runs")

        # the faulty contexts
        await self.check_dead(3, EVENT_DATA_WRITE)
        await self.check_dead(4, EVENT_WINDOW)
        self.check_frames(windowed, required=2 * windowed.frames_per_buffer)
        self.check_frames(erring, required=erring.frames_per_buffer)
        self.check_frames(flooded, required=4)
        state = await self.host.control(2)
        if state["dead"]:
            self.errors.append("flooded context 2 died")
        await self.check_counters(2, packets_discarded=flood.sent.get(2, 0), firings_lost=0)
        await self.check_counters(6, packets_discarded=flood.sent.get(6, 0))
        self.record(f"flood packets sent: {flood.sent}")
        if not flood.sent.get(2) or not flood.sent.get(6):
            self.errors.append(f"flood did not reach both users: {flood.sent}")


@pyuvm.test()
class StalledPacket(FaultTest):
    expected_cycles = 12_400
    timeout = 2000
    stall_beats = 60

    async def scenario(self):
        cover_scenario("run_clear")
        await self.host.write_global("FIRE_TIMEOUT", self.timeout)
        self.board.fire_timeout = self.timeout
        setup = ContextSetup(0)
        self.board.plan.fixed[(0, 2, 1)] = "stall"
        stall = StreamStall(self.dut, self.board.source, user_of(0, 1), self.stall_beats,
                            armed=lambda: any(g.fault == "stall" and g.start_cycle >= 0 for g in self.board.grants))
        stall.start()
        await self.start_context(setup)

        async def stalled():
            return stall.stall_cycle is not None

        await self.wait_for(stalled, "the stream stalled part way through a packet", 100_000, step=32)
        await ClockCycles(self.dut.clk, self.timeout // 2)
        started = self.groups_granted(0)

        # grant retire, the rest of the group and one admitted group time out, then the open packet closes
        allowance = 2 * self.timeout + 2000
        await self.stop_within(0, allowance)
        late = self.groups_granted(0) - started
        if late > 2:
            self.errors.append(f"{late} groups granted after run was cleared")
        lost = await self.host.read_context(0, "FIRINGS_LOST")
        if lost < 1:
            self.errors.append("FIRINGS_LOST did not count the stalled firing")
        cause = await self.host.read_context(0, "IRQ_CAUSE")
        if not cause & IRQ_STOPPED:
            self.errors.append(f"stopped cause not raised: IRQ_CAUSE {cause:#x}")
        self.check_frames(setup, required=2)
        written = await self.host.read_context(0, "FRAMES_WRITTEN")
        if written != 2:
            self.errors.append(f"FRAMES_WRITTEN {written}, expected the 2 groups before the stall")
        await self.check_group_counters(0)
        stall.release()
        await ClockCycles(self.dut.clk, 2 * self.timeout)
        state = await self.host.control(0)
        if state["active"] or state["run"]:
            self.errors.append(f"context 0 control {state['raw']:#x} after the stalled packet's tail")


@pyuvm.test()
class StalledPacketEachContext(FaultTest):
    # contexts 1 to 7 in turn each stop a packet part way and are stopped, while context 0 runs throughout
    timeout = 1000
    stall_beats = 30
    quantum = 256

    def stall_started(self, ctx):
        # the board sends in grant order with three slots, so the stalled grant is among the last few
        return any(g.ctx == ctx and g.fault == "stall" and g.start_cycle >= 0 for g in self.board.grants[-8:])

    async def drain_stream(self):
        async def idle():
            return not self.board.pending and self.board.source.empty() and self.board.source.idle()

        await self.wait_for(idle, "the board's queued packets sent", 50_000, step=32)
        await ClockCycles(self.dut.clk, 2 * self.timeout)

    async def wait_inactive(self, ctx):
        async def inactive():
            return not (await self.host.control(ctx))["active"]

        await self.wait_for(inactive, f"context {ctx} inactive", 50_000, step=32)

    async def scenario(self):
        self.cycle_limit = 250_000
        cover_scenario("run_clear")
        await self.host.write_global("FIRE_TIMEOUT", self.timeout)
        await self.host.write_global("QUANTUM", self.quantum)
        self.board.fire_timeout = self.timeout
        neighbour = ContextSetup(0, small_acq(16, 8, 2, channels=32), frames=8, hop=8, hi=8, ring_frames=16)
        await self.start_context(neighbour)
        stall = StreamStall(self.dut, self.board.source, 0, self.stall_beats, armed=lambda: False)
        stall.start()

        # the open packet closes one timeout after the stalled grant is retired, as in StalledPacket
        allowance = 2 * self.timeout + 2000
        stalled = {}
        for ctx in range(1, 8):
            setup = ContextSetup(ctx, small_acq(8, 8, 3), frames=8, hop=8, hi=8, ring_frames=16)
            stalled[ctx] = setup
            self.board.plan.fixed[(ctx, 2, 1)] = "stall"
            stall.arm(user_of(ctx, 1), lambda ctx=ctx: self.stall_started(ctx))
            await self.start_context(setup)

            async def stopped():
                return stall.stall_cycle is not None

            await self.wait_for(stopped, f"the stream stalled part way through a packet of context {ctx}", 50_000,
                                step=32)
            await ClockCycles(self.dut.clk, self.timeout // 2)
            started = self.groups_granted(ctx)
            await self.stop_within(ctx, allowance)
            late = self.groups_granted(ctx) - started
            if late > 2:
                self.errors.append(f"context {ctx}: {late} groups granted after run was cleared")
            cause = await self.host.read_context(ctx, "IRQ_CAUSE")
            if not cause & IRQ_STOPPED:
                self.errors.append(f"context {ctx} stopped cause not raised: IRQ_CAUSE {cause:#x}")
            state = await self.host.control(0)
            if state["dead"] or not state["run"]:
                self.errors.append(f"context 0 control {state['raw']:#x} after the stall of context {ctx}")

            # the board takes no grant while it sends the packets queued behind the stall
            self.board.hold = True
            stall.release()
            await self.drain_stream()
            self.board.hold = False

        # context 0 goes on after the last stall, then stops
        before = self.frames_written(neighbour)
        await self.wait_frames(neighbour, before + 2, cycles=50_000)
        await self.host.stop(0)
        await self.wait_inactive(0)
        await self.drain_stream()

        result = self.check_credits(list(range(8)))
        for ctx, setup in [(0, neighbour)] + list(stalled.items()):
            frames = self.check_model_frames(setup, result)
            if ctx == 0:
                self.check_images(setup, frames, required=1)
            elif len(frames) != 2:
                self.errors.append(f"context {ctx}: {len(frames)} frames, expected the 2 groups before the stall")
            await self.check_counters(ctx, firings_lost=result.lost.get(ctx, 0),
                                      packets_discarded=result.discarded.get(ctx, 0), frames_written=len(frames),
                                      frames_dropped=0)
            await self.check_group_counters(ctx)
        for ctx in stalled:
            outcomes = [(r.outcome, result.packets[r.packet].outcome if r.packet >= 0 else "")
                        for r in result.grants if r.ctx == ctx and r.key.fault == "stall"]
            if outcomes != [("lost", "stalled")]:
                self.errors.append(f"context {ctx}: the stalled firing ended {outcomes} in the ingress model, "
                                   f"expected one grant lost to a stalled packet")
        self.record(f"FIRINGS_LOST by context {dict(sorted(result.lost.items()))}, PACKETS_DISCARDED "
                    f"{dict(sorted(result.discarded.items()))}, context 0 wrote {self.frames_written(neighbour)} "
                    f"frames and {self.images_done(neighbour)} images")


class NeighbourKill(FaultTest):
    async def kill_beside(self, doomed, event, images_before):
        neighbour = ContextSetup(1, frames=8, hop=4, hi=8, ring_frames=12)
        await self.start_all([neighbour, doomed])
        seen_dead = await self.wait_dead(doomed.ctx)
        await self.check_dead(doomed.ctx, event)
        await self.check_neighbour(neighbour, groups=16, images=3)
        self.check_quiet_after(doomed.ctx, seen_dead)
        self.check_frames(doomed, required=0)
        images = await self.host.read_context(doomed.ctx, "IMAGES_WRITTEN")
        if images != images_before:
            self.errors.append(f"context {doomed.ctx} IMAGES_WRITTEN {images}, expected {images_before}")
        self.check_images(doomed, self.check_frames(doomed, required=0), required=images_before)
        await self.stop_within(doomed.ctx, STOP_ALLOWANCE)
        await self.check_group_counters(doomed.ctx, unpresented=2)
        await self.recover(doomed.ctx)


@pyuvm.test()
class KillDuringTileRead(NeighbourKill):
    expected_cycles = 26_400

    async def scenario(self):
        cover_scenario("isolation_kill")
        doomed = ContextSetup(2, frames=8, hop=8, hi=8, ring_frames=16)
        bad = doomed.ring[2]
        self.memory.error_ranges.append((bad.address, bad.address + bad.req_count, "read"))
        await self.kill_beside(doomed, EVENT_DATA_READ, images_before=0)
        tiles = [r for r in self.memory.requests_of(2, write=False, traffic_class=3)]
        if not tiles:
            self.errors.append("context 2 issued no tile read")


@pyuvm.test()
class KillDuringImageWrite(NeighbourKill):
    expected_cycles = 32_100

    async def scenario(self):
        cover_scenario("isolation_kill")
        doomed = ContextSetup(2, frames=8, hop=4, hi=8, ring_frames=12)
        bad = doomed.images[1]
        self.memory.error_ranges.append((bad.address, bad.address + bad.req_count, "write"))
        await self.kill_beside(doomed, EVENT_DATA_WRITE, images_before=1)
        hit = [r for r in self.memory.requests_of(2, write=True, traffic_class=4)
               if bad.address <= r.address < bad.address + bad.req_count]
        if not hit:
            self.errors.append("no image burst of context 2 reached the failing buffer")


@pyuvm.test()
class KillDuringSolve(FaultTest):
    # context 5 dies on a frame write while its job is in the Jacobi sweeps, and context 6's first ensemble
    # waits behind that job
    expected_cycles = 30_300
    doomed_ctx = 5
    next_ctx = 6
    sweeps = 31
    groups = 16
    images = 2
    margin = 64
    quantum = 256

    def doomed_setup(self, sweeps):
        # pairs below a threshold of 2^-40 of the trace are skipped and never reach zero, so with a tolerance
        # of 0 every job runs to the sweep limit
        setup = ContextSetup(self.doomed_ctx, small_acq(8, 8, 1), frames=8, hop=8, hi=8, ring_frames=48,
                             sweeps=sweeps, threshold=0x2B800000, tolerance=0)
        return setup

    def next_setup(self):
        return ContextSetup(self.next_ctx, small_acq(16, 8, 2, channels=32), frames=8, hop=8, hi=8,
                            ring_frames=16, weight_acq=4)

    def tile_reads(self, ctx, since):
        return [r for r in self.memory.requests_of(ctx, write=False, traffic_class=3) if r.cycle >= since]

    def frame_ready(self, setup, number, since):
        # the write response of the frame's last burst, or None while it is due
        responses = self.memory.responses_of(setup.ctx, 2, since)
        last = (number + 1) * tiles_of(setup) - 1
        return responses[last][0] if len(responses) > last else None

    async def wait_reads(self, ctx, since, count):
        async def enough():
            return len(self.tile_reads(ctx, since)) >= count

        await self.wait_for(enough, f"{count} tile reads of context {ctx}", 200_000, step=8)

    async def settle(self):
        await self.reset()
        self.board.reset_state(clear_history=True)
        self.board.stop_after.clear()

    async def solve_window(self):
        # with a sweep limit of 1, the cycles from the last Gram read to the first projection read hold the
        # end of the Gram phase, the conversion, one sweep and the ranking
        setup = self.doomed_setup(sweeps=1)
        since = self.memory.cycle
        self.board.stop_after[setup.ctx] = setup.frames
        await self.start_context(setup)
        await self.wait_images(setup, 1)
        reads = self.tile_reads(setup.ctx, since)
        gram = setup.frames * tiles_of(setup)
        sweeps = await self.host.read_context(setup.ctx, "JACOBI_RESULT")
        if sweeps != 1:
            self.errors.append(f"context {setup.ctx} JACOBI_RESULT {sweeps} with a sweep limit of 1")
        await self.host.stop(setup.ctx)
        await self.settle()
        if len(reads) <= gram:
            raise AssertionError(f"context {setup.ctx} wrote an image after only {len(reads)} tile reads")
        window = reads[gram].cycle - reads[gram - 1].cycle
        self.record(f"context {setup.ctx} alone with one sweep: {window} cycles from the last Gram read to the "
                    f"first projection read")
        return window

    async def solo_images(self, setup):
        self.board.stop_after[setup.ctx] = self.groups
        await self.start_context(setup)
        await self.wait_frames(setup, self.groups)
        await self.wait_images(setup, self.images)
        frames = self.check_frames(setup, required=self.groups)
        self.check_images(setup, frames, required=self.images)
        size = memory.image_bytes(setup.pixels)
        images = [self.memory.read_bytes(setup.images[k].address, size) for k in range(self.images)]
        await self.host.stop(setup.ctx)
        await self.settle()
        return images

    def fail_next_frame(self, setup, since):
        # every burst of the first frame not yet begun is answered with SLVERR
        bursts = len([r for r in self.memory.requests_of(setup.ctx, write=True, traffic_class=2)
                      if r.cycle >= since])
        number = -(-bursts // tiles_of(setup))
        address = setup.frame_address(number)
        self.memory.error_ranges.append((address, address + memory.frame_bytes(setup.pixels), "write"))
        return number

    async def scenario(self):
        cover_scenario("isolation_kill")
        cover_scenario("write_error")
        window = await self.solve_window()
        alone = await self.solo_images(self.next_setup())

        doomed = relocate(self.doomed_setup(self.sweeps))
        following = relocate(self.next_setup())
        since = self.memory.cycle
        for setup in (doomed, following):
            self.add_context(setup)
            await self.host.program(setup)
        gram = doomed.frames * tiles_of(doomed)

        # four groups of context 5 and four of context 6 per round, so that context 6 fills an ensemble long
        # before context 5 fills its ring
        await self.host.write_global("QUANTUM", self.quantum)

        # the neighbour runs once the doomed job has started, so that its first ensemble waits behind it
        await self.host.run(doomed.ctx)
        await self.wait_reads(doomed.ctx, since, 1)
        await self.host.run(following.ctx)
        await self.wait_reads(doomed.ctx, since, gram)
        gram_end = self.tile_reads(doomed.ctx, since)[gram - 1].cycle

        # the error is armed once the solo window has passed, so the Gram tail, the conversion and the first
        # sweep are over, and the kill must land before the eigensolver's result (JACOBI_RESULT still 0)
        async def armable():
            return (self.memory.cycle >= gram_end + window + self.margin
                    and self.frame_ready(following, following.frames - 1, since) is not None)

        await self.wait_for(armable, f"the first sweep of context {doomed.ctx} over and an ensemble of context "
                            f"{following.ctx} ready", 200_000, step=8)

        # between edges, so that the monitor has recorded the bursts of this cycle
        await FallingEdge(self.dut.clk)
        failing = self.fail_next_frame(doomed, since)
        seen_dead = await self.wait_dead(doomed.ctx, cycles=100_000)
        errors = [cycle for cycle, resp in self.memory.responses_of(doomed.ctx, 2, since) if resp]
        if not errors:
            raise AssertionError(f"context {doomed.ctx} died with no error response on its frames")
        kill = errors[0]
        reads = self.tile_reads(doomed.ctx, since)
        ready = self.frame_ready(doomed, doomed.frames - 1, since)
        self.record(f"context {doomed.ctx}: frame {failing} answered SLVERR {kill - gram_end} cycles after the "
                    f"last Gram read, one-sweep window {window} cycles")

        # the job ended before its eigensolver finished and counts no more cycles
        await self.check_dead(doomed.ctx, EVENT_DATA_WRITE)
        for name in ("JACOBI_RESULT", "JACOBI_OFFDIAG"):
            value = await self.host.read_context(doomed.ctx, name)
            if value:
                self.errors.append(f"context {doomed.ctx} {name} {value:#x} after a kill in the sweeps of its "
                                   f"first job")
        served = await self.host.read_context(doomed.ctx, "SVD_CYCLES")
        await ClockCycles(self.dut.clk, 2000)
        later = await self.host.read_context(doomed.ctx, "SVD_CYCLES")
        if later != served:
            self.errors.append(f"context {doomed.ctx} SVD_CYCLES went from {served} to {later} after the kill")

        # the neighbour's jobs, its first one next
        await self.check_neighbour(following, groups=self.groups, images=self.images)
        for number, expected in enumerate(alone):
            if self.memory.read_bytes(following.images[number].address, len(expected)) != expected:
                self.errors.append(f"context {following.ctx} image {number} differs from its solo run")
        first = self.tile_reads(following.ctx, since)[0].cycle
        self.record(f"context {following.ctx}: first tile read {first - kill} cycles after the error response, "
                    f"context {doomed.ctx} SVD_CYCLES {served}")
        # the killed job had most of its 31 sweeps left, so a next job that waited for them would start far
        # later than one sweep after the kill
        if not kill <= first <= kill + window:
            self.errors.append(f"context {following.ctx} first tile read {first - kill} cycles after the error "
                               f"response, expected within {window}")
        if not kill - reads[0].cycle <= served <= first - ready:
            self.errors.append(f"context {doomed.ctx} SVD_CYCLES {served}, expected {kill - reads[0].cycle} to "
                               f"{first - ready} from its first tile read, its ensemble and the next job")

        # the dead context
        self.check_quiet_after(doomed.ctx, seen_dead)
        if len(self.tile_reads(doomed.ctx, since)) != gram:
            self.errors.append(f"context {doomed.ctx} issued {len(self.tile_reads(doomed.ctx, since))} tile "
                               f"reads, expected the {gram} of its Gram phase and no projection read")
        if [r for r in self.memory.requests_of(doomed.ctx, write=True, traffic_class=4) if r.cycle >= since]:
            self.errors.append(f"context {doomed.ctx} wrote image bursts for its aborted job")
        if self.frames_written(doomed) != failing:
            self.errors.append(f"context {doomed.ctx}: {self.frames_written(doomed)} frames in memory, expected "
                               f"the {failing} before the failing one")
        self.check_frames(doomed, required=failing)
        await self.check_counters(doomed.ctx, frames_written=failing, images_written=0, images_dropped=0,
                                  jobs_done=0, firings_lost=0, packets_discarded=0)
        cause = await self.host.read_context(doomed.ctx, "IRQ_CAUSE")
        if not cause & IRQ_DEAD or cause & IRQ_IMAGE_DONE:
            self.errors.append(f"context {doomed.ctx} IRQ_CAUSE {cause:#x}, expected dead and no image done")
        await self.stop_within(doomed.ctx, STOP_ALLOWANCE)
        cause = await self.host.read_context(doomed.ctx, "IRQ_CAUSE")
        if not cause & IRQ_STOPPED:
            self.errors.append(f"context {doomed.ctx} stopped cause not raised: IRQ_CAUSE {cause:#x}")
        await self.check_group_counters(doomed.ctx, unpresented=2)
        await self.recover(doomed.ctx)


@pyuvm.test()
class RefusedRun(FaultTest):
    expected_cycles = 18_200

    async def scenario(self):
        setup = ContextSetup(0, frames=8, hop=4, hi=8, ring_frames=11)
        self.add_context(setup)
        await self.host.program(setup)
        await self.host.write_context(0, "CONTROL_SET", RUN_BIT)
        refused = await self.host.read_context(0, "REFUSE_CAUSE")
        state = await self.host.control(0)
        cause = await self.host.read_context(0, "IRQ_CAUSE")
        if refused != REFUSE_RING:
            self.errors.append(f"REFUSE_CAUSE {refused:#x} with RING_FRAMES 11 < 8 + 4, expected {REFUSE_RING:#x}")
        if state["run"] or state["active"]:
            self.errors.append(f"refused run took effect: control {state['raw']:#x}")
        if not cause & IRQ_RUN_REFUSED:
            self.errors.append(f"run refused cause not raised: IRQ_CAUSE {cause:#x}")
        await ClockCycles(self.dut.clk, 3000)
        if self.board.grants:
            self.errors.append(f"{len(self.board.grants)} grants for a refused context")
        if self.memory.requests_of(0):
            self.errors.append("a refused context issued bus requests")

        setup.ring_frames = 12
        await self.host.write_context(0, "RING_FRAMES", 12)
        await self.host.write_context(0, "IRQ_CAUSE", 0xFF)
        await self.host.run(0)
        self.board.stop_after[0] = 12
        await self.wait_frames(setup, 12)
        await self.wait_images(setup, 2)
        frames = self.check_frames(setup, required=12)
        self.check_images(setup, frames, required=2)
        await self.check_group_counters(0)


@pyuvm.test()
class SlowNeighbourTiming(test_targets_ci.BeamformerBusyShort):
    # context 7 writes one burst at a time into a slow window and its descriptor blocks come back late, while
    # the seven other contexts stay backlogged
    expected_cycles = 112_000
    slow = 7
    descriptor_delay = 2000
    response_delay = 400

    def prepare(self, setups):
        cover_scenario("slow_neighbour")
        setup = setups[self.slow]
        setup.bus_writes = 1
        self.memory.slow_down(reads=[(setup.base, setup.base + 0x1000, self.descriptor_delay)],
                              responses=[(setup.base, setup.limit, self.response_delay)])

    def measured(self, setups):
        return [ctx for ctx in setups if ctx != self.slow]

    def check_phase(self):
        writes = self.memory.most_outstanding.get((self.slow, True), 0)
        self.record(f"context {self.slow}: {self.memory.delayed['read']} descriptor reads and "
                    f"{self.memory.delayed['response']} write responses delayed, at most {writes} writes "
                    f"outstanding")
        if not self.memory.delayed["read"] or not self.memory.delayed["response"]:
            self.errors.append(f"the slow ranges were not used: {self.memory.delayed}")
        if writes > 1:
            self.errors.append(f"context {self.slow} had {writes} writes outstanding with BUS_LIMITS.WRITES 1")
        super().check_phase()


# the filtered tests run in this suite; the test decorator leaves each test in the module that defines it
globals().update({name: test for name, test in vars(test_targets_faults_filtered).items() if isinstance(test, (Test, TestGenerator))})
