import random

import pyuvm
from cocotb.triggers import ClockCycles

from regmap import (DEAD_BIT, EVENT_DATA_READ, EVENT_DATA_WRITE, EVENT_WINDOW, IRQ_RUN_REFUSED, IRQ_STOPPED,
                    RUN_BIT)
import test_targets_ci
from scene import ContextSetup
from targets import Flood, StreamStall, TargetTest, small_acq, user_of
from tb import cover_scenario
from test_targets_faults_filtered import FairnessSvdFilteredShort, FilteredSlowResponses  # noqa: F401
from ysr_model import memory

STOP_ALLOWANCE = 20_000
REFUSE_RING = 1 << 0


def relocate(setup):
    setup.rebuild_programs(ring_descriptor_offset=0x400, image_descriptor_offset=0xC00,
                           ring_data_offset=0x40000, image_data_offset=0xC0000)
    return setup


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
        late = [r for r in self.memory.requests_of(ctx) if r.cycle > cycle]
        if late:
            self.errors.append(f"context {ctx} issued {len(late)} bus requests after it was seen dead, "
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
        self.cycle_limit = 900_000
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
    timeout = 2000
    stall_beats = 60

    async def scenario(self):
        self.cycle_limit = 300_000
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


class NeighbourKill(FaultTest):
    async def kill_beside(self, doomed, event, images_before):
        self.cycle_limit = 600_000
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
class RefusedRun(FaultTest):
    async def scenario(self):
        self.cycle_limit = 300_000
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

