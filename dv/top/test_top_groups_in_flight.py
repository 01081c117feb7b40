import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

from regmap import IRQ_STOPPED
from scene import ContextSetup, default_acq
from tb import TopTest, cover_scenario

SLOW_DESCRIPTOR_CYCLES = 700
PENDING_GOAL = 17


@pyuvm.test()
class SlowDescriptorsManyGroups(TopTest):
    """One-angle 8x8 groups, one descriptor per block, every descriptor read answered 700 cycles late.

    Frames are dropped under the stream hold limit, so more than 16 groups of the context wait between the
    token queue and the frame stream. Run is then cleared with them pending. ACTIVE must stay set until every
    granted group has been written or dropped, fall once, and stay clear.
    """

    expected_cycles = 6_000

    async def scenario(self):
        cover_scenario("groups_in_flight")
        _, channels = await self.build_sizes()
        acq = default_acq(channels=min(channels, 16), samples=48, cols=8, rows=8)
        acq.angles = acq.angles[:1]
        setup = ContextSetup(0, acq, ring_frames=48, ring_buffers=12, frames_per_buffer=1, ring_block=1,
                             image_buffers=4, image_block=1, irq_enable=IRQ_STOPPED)
        # the ring and image descriptor blocks lie in the first 4 KB of the window
        self.memory.slow_down(reads=[(setup.base, setup.base + 0x1000, SLOW_DESCRIPTOR_CYCLES)])
        stops = []
        cocotb.start_soon(self._watch_irq(stops))
        await self.start_context(setup)

        async def backlog():
            return self.granted_groups(0) - await self.frames_taken() >= PENDING_GOAL

        await self.wait_for(backlog, f"{PENDING_GOAL} groups pending", 12_000, step=32)
        dropped = await self.host.read_context(0, "FRAMES_DROPPED")
        if dropped < 2:
            self.errors.append(f"{dropped} frames dropped before the clear, the hold limit was not reached")
        if stops:
            self.errors.append(f"stopped raised at cycle {stops[0]} while run was set")
        await self.host.stop(0)
        clear_cycle = self.memory.cycle

        async def stopped():
            return bool(stops)

        await self.wait_for(stopped, "ACTIVE to fall after the clear", 8_000, step=16)
        fall = stops[0]
        self.logger.info(f"run cleared at cycle {clear_cycle}, ACTIVE fell at cycle {fall}")
        taken_at_fall = await self.frames_taken()
        state = await self.host.control(0)
        if state["active"] or state["run"]:
            self.errors.append(f"CONTROL reads {state['raw']:#x} after the stopped interrupt")
        await self.host.write_context(0, "IRQ_CAUSE", IRQ_STOPPED)
        await ClockCycles(self.dut.clk, 2_000)

        # once idle, nothing of the context moves and ACTIVE does not come back
        if len(stops) > 1:
            self.errors.append(f"stopped raised again at cycle {stops[1]}, first at cycle {fall}")
        state = await self.host.control(0)
        if state["active"]:
            self.errors.append(f"ACTIVE set again after it fell at cycle {fall}")
        late = self.memory.presented_after(0, fall)
        if late:
            self.errors.append(f"{len(late)} bus requests of the context after ACTIVE fell, first at cycle "
                               f"{late[0].presented}")
        written = await self.host.read_context(0, "FRAMES_WRITTEN")
        dropped = await self.host.read_context(0, "FRAMES_DROPPED")
        if written + dropped != taken_at_fall:
            self.errors.append(f"{taken_at_fall} frames written or dropped when ACTIVE fell, "
                               f"{written + dropped} later")

        # every granted group is a complete group, so it is written or dropped exactly once
        groups = self.granted_groups(0)
        if written + dropped != groups:
            self.errors.append(f"FRAMES_WRITTEN {written} and FRAMES_DROPPED {dropped} for {groups} groups granted")
        if written != self.frames_written(setup):
            self.errors.append(f"FRAMES_WRITTEN {written}, {self.frames_written(setup)} frames in the ring buffers")
        self.check_frames(setup, allowed_skips=dropped, required=2)
        await self.check_group_counters(0)

    async def frames_taken(self):
        return (await self.host.read_context(0, "FRAMES_WRITTEN")
                + await self.host.read_context(0, "FRAMES_DROPPED"))

    async def _watch_irq(self, stops):
        # with only the stopped cause enabled, irq rises at the edge after ACTIVE falls
        previous = 0
        while True:
            await RisingEdge(self.dut.clk)
            level = int(self.dut.irq.value)
            if level and not previous:
                stops.append(self.memory.cycle)
            previous = level
