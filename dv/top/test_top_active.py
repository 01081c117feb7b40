import random

import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

from active import ActiveMonitor
from filtered import FILTERED_CLASS, TILE_READ_CLASS, scene_shift, with_filter
from regmap import DEAD_BIT, IRQ_STOPPED, REGMAP, RUN_BIT
from scene import ContextSetup, Scene
from targets import group_cost, looped, small_acq
from tb import AXI_SLVERR, TopTest
from test_top_filtered import FilteredTopTest
from ysr_model import memory

DESCRIPTOR_CLASS = 0
FRAME_CLASS = 2
DESCRIPTOR_SPAN = 0x1000
# counters that move only while the context holds work
WORK_COUNTERS = ("GROUPS_DONE", "PIXEL_FIRINGS", "FRAMES_WRITTEN", "FRAMES_DROPPED", "JOBS_DONE", "IMAGES_WRITTEN",
                 "BLOCKS_WRITTEN")


def active_setup(ctx, angles, **options):
    options.setdefault("irq_enable", IRQ_STOPPED)
    return ContextSetup(ctx, small_acq(8, 8, angles), **options)


class ActiveMixin:
    monitored = ()

    def start_monitor(self, contexts=None):
        self.monitor = ActiveMonitor(self, contexts if contexts is not None else self.monitored)
        self.monitor.start()

    def check_phase(self):
        monitor = getattr(self, "monitor", None)
        if monitor is None:
            self.errors.append("the ACTIVE monitor never started")
        else:
            self.errors += monitor.check()
            for ctx in monitor.contexts:
                self.logger.info(f"context {ctx}: {len(monitor.samples[ctx])} ACTIVE samples, run sets at "
                                 f"{monitor.run_sets[ctx]}, stopped at {[stop for stop, _ in monitor.stops[ctx]]}")
                for line in monitor.summary(ctx):
                    self.logger.info(f"context {ctx}, {line}")
        super().check_phase()

    def requests_since(self, ctx, cycle, write=None, traffic_class=None):
        return [r for r in self.memory.requests_of(ctx, write, traffic_class) if r.cycle > cycle]

    async def wait_request(self, ctx, since, what, cycles=20_000, **selection):
        for _ in range(cycles):
            found = self.requests_since(ctx, since, **selection)
            if found:
                return found[0]
            await RisingEdge(self.dut.clk)
        raise AssertionError(f"watchdog: no {what} of context {ctx} within {cycles} cycles")

    async def stop_and_settle(self, ctx, settle=600):
        # run clear, the fall of ACTIVE, one stopped cause, and no work counter moving after the fall
        since = self.monitor.cycle
        await self.host.stop(ctx)
        fall = await self.monitor.wait_fall(ctx, since)
        counters = [await self.host.read_context(ctx, name) for name in WORK_COUNTERS]
        stop = await self.monitor.wait_stop(ctx, since)
        if stop is None:
            self.errors.append(f"context {ctx}: no stopped cause after ACTIVE read clear at cycle {fall}")
        await ClockCycles(self.dut.clk, settle)
        later = [await self.host.read_context(ctx, name) for name in WORK_COUNTERS]
        for name, before, after in zip(WORK_COUNTERS, counters, later):
            if before != after:
                self.errors.append(f"context {ctx}: {name} went from {before} to {after} after ACTIVE read clear "
                                   f"at cycle {fall}")
        return fall


class ActiveTest(ActiveMixin, TopTest):
    pass


class ActiveFilteredTest(ActiveMixin, FilteredTopTest):
    pass


class NeighbourTest(ActiveTest):
    # context 0 has four-angle groups and context 1 one-angle groups, with a quantum of one group of context 0
    monitored = (0, 1)

    async def start_pair(self):
        neighbour = looped(active_setup(0, 4))
        setup = looped(active_setup(1, 1))
        self.start_monitor()
        await self.host.write_global("QUANTUM", group_cost(neighbour))
        self.add_context(neighbour)
        self.add_context(setup)
        await self.host.program(neighbour)
        await self.host.program(setup)
        await self.host.run(0)
        return setup

    async def wait_group_start(self, ctx, cycles=20_000):
        count = len(self.board.grants)
        for _ in range(cycles):
            if any(g.ctx == ctx and g.angle == 0 for g in self.board.grants[count:]):
                return
            await RisingEdge(self.dut.clk)
        raise AssertionError(f"watchdog: no group of context {ctx} started within {cycles} cycles")


@pyuvm.test()
class ClearBehindNeighbour(NeighbourTest):
    # context 1 is cleared while a group of context 0 is granted, so the group of context 1 admitted behind it
    # is granted after the clear
    expected_cycles = 5_700
    offsets = (2, 30, 90)

    async def scenario(self):
        await self.start_pair()
        await self.host.run(1)

        granted_after = 0
        for offset in self.offsets:
            await self.wait_group_start(0)
            await ClockCycles(self.dut.clk, offset)
            cleared = self.monitor.cycle
            before = self.board.cycle
            fall = await self.stop_and_settle(1)
            late = [g for g in self.board.grants if g.ctx == 1 and g.cycle > before]
            granted_after += bool(late)
            self.logger.info(f"offset {offset}: run clear at cycle {cleared}, {len(late)} grants of context 1 "
                             f"after it, ACTIVE read clear at cycle {fall}")
            if len(late) > 2:
                self.errors.append(f"offset {offset}: {len(late)} groups of context 1 granted after its run clear")
            await self.host.run(1)
        if not granted_after:
            self.errors.append("no group of context 1 was granted after its run clear; the test misses its case")


@pyuvm.test()
class KilledBehindNeighbour(NeighbourTest):
    # context 1 is run while a group of context 0 is granted and is admitted behind it; its first descriptor
    # read is held long enough for that admission, answered with SLVERR, and RUN is cleared a few cycles later
    expected_cycles = 7_700
    offsets = (2, 20, 60)
    hold = 500

    async def scenario(self):
        setup = await self.start_pair()
        block = setup.ring_program.blocks[0][0]
        self.memory.slow_down(reads=[(block, block + DESCRIPTOR_SPAN, self.hold)])

        admitted = 0
        for offset in self.offsets:
            self.memory.error_ranges.append((block, block + DESCRIPTOR_SPAN // 2, "read"))
            done = await self.host.read_context(1, "GROUPS_DONE")
            await self.wait_group_start(0)
            await ClockCycles(self.dut.clk, offset)
            since = self.memory.cycle
            await self.host.write_context(1, "CONTROL_SET", RUN_BIT)
            read = await self.wait_failing_read(since)
            await ClockCycles(self.dut.clk, 4)
            state = await self.host.control(1)
            if not state["dead"]:
                self.errors.append(f"offset {offset}: context 1 not dead after the error response to its "
                                   f"descriptor read at cycle {read.cycle}")
            fall = await self.stop_and_settle(1)
            closed = await self.host.read_context(1, "GROUPS_DONE") - done
            admitted += bool(closed)
            self.logger.info(f"offset {offset}: descriptor read at cycle {read.cycle}, ACTIVE read clear at cycle "
                             f"{fall}, {closed} groups closed")
            self.memory.error_ranges.clear()
            await self.host.write_context(1, "CONTROL_CLEAR", DEAD_BIT)
        if not admitted:
            self.errors.append("no group of context 1 was admitted before its kill; the test misses its case")

    async def wait_failing_read(self, since):
        # the descriptor read that meets the error range, once its response is in
        for _ in range(3 * self.hold + 2_000):
            failing = [r for r in self.requests_since(1, since, write=False, traffic_class=DESCRIPTOR_CLASS)
                       if self.memory.errored(r)]
            if failing and not self.memory.outstanding.get((1, False), 0):
                return failing[0]
            await RisingEdge(self.dut.clk)
        raise AssertionError("watchdog: no answered descriptor read of context 1 in the error range")


@pyuvm.test()
class ClearWithoutWork(ActiveTest):
    # a running context that is never admitted is cleared with no program, after its descriptor fetches, and
    # in the write right after its run set while the fetches are in flight; context 0 runs beside it with its
    # interrupts masked, so every rise of irq is a stopped cause of context 2
    expected_cycles = 4_200
    monitored = (2,)

    async def scenario(self):
        neighbour = looped(active_setup(0, 3, irq_enable=0))
        setup = active_setup(2, 1, weight_acq=0)
        self.start_monitor()
        await self.start_context(neighbour)
        self.add_context(setup)
        await self.host.program(setup)
        for name in ("RING_CMDPTR", "IMAGE_CMDPTR", "FILTER_CMDPTR"):
            await self.host.write_context(2, name, 0)
        for _ in range(2):
            await self.host.run(2)
            await ClockCycles(self.dut.clk, 100)
            await self.stop_and_settle(2, settle=400)
        if self.requests_since(2, 0):
            self.errors.append(f"bus request of a context without a program: {self.requests_since(2, 0)[0]}")

        await self.host.write_context(2, "RING_CMDPTR", setup.ring_program.command_pointer)
        await self.host.write_context(2, "IMAGE_CMDPTR", setup.image_program.command_pointer)
        await self.host.run(2)
        await ClockCycles(self.dut.clk, 300)
        await self.stop_and_settle(2, settle=400)
        await self.host.write_context(2, "CONTROL_SET", RUN_BIT)
        await self.stop_and_settle(2, settle=400)

        # the cause is cleared in every write slot after the run clear, so that a second setting shows on irq
        for wait in (0, 100):
            await self.host.write_context(2, "CONTROL_SET", RUN_BIT)
            await ClockCycles(self.dut.clk, wait)
            await self.host.stop(2)
            for _ in range(8):
                await self.host.write_context(2, "IRQ_CAUSE", IRQ_STOPPED)
            await ClockCycles(self.dut.clk, 300)

        runs = len(self.monitor.run_sets[2])
        stops = len([rise for rise in self.monitor.irq_rises if rise > self.monitor.run_sets[2][0]])
        if stops != runs:
            self.errors.append(f"context 2: {stops} stopped causes for {runs} run clears")


class FilteredClear(ActiveFilteredTest):
    # FILTER.ENSEMBLE with N = 4 on an 8x8 grid, run cleared in the projection of a job while every write
    # response takes 40 to 140 cycles; each offset is a job and the cycles after its first projection read
    monitored = (0,)
    buffer_blocks = 1
    offsets = ((0, 0), (1, 4), (2, 12), (1, 0), (2, 30))

    def setup(self):
        setup = active_setup(0, 1, frames=4, hop=4, lo=1, hi=4, ring_frames=8, sweeps=2)
        shift = scene_shift(Scene(self.seed, setup), setup)
        return with_filter(setup, ensemble=True, velocity=False, shift=shift, buffers=4,
                           buffer_blocks=self.buffer_blocks, block=1)

    def slow_responses(self, setup):
        rng = random.Random(self.seed)
        return [(address, address + 0x1000, rng.randint(40, 140))
                for address in range(setup.base, setup.limit, 0x1000)]

    async def scenario(self):
        setup = self.setup()
        self.memory.slow_down(responses=self.slow_responses(setup))
        self.start_monitor()
        self.add_context(setup)
        self.load_filtered(setup)
        await self.host.program(setup)
        await self.program_filter(setup)
        tiles = memory.frame_bytes(setup.pixels) // memory.TILE_BYTES
        for job, offset in self.offsets:
            since = self.memory.cycle
            await self.host.run(0)
            start = await self.wait_trigger(setup, since, tiles, job)
            await ClockCycles(self.dut.clk, offset)
            phase = self.filter_phase(0, self.memory.cycle, start)
            fall = await self.stop_and_settle(0)
            blocks = len(self.requests_since(0, since, write=True, traffic_class=FILTERED_CLASS))
            self.logger.info(f"job {job}, offset {offset}: run clear in the {phase}, {blocks} filtered bursts in "
                             f"the run, ACTIVE read clear at cycle {fall}")

    async def wait_trigger(self, setup, since, tiles, job):
        # the first tile read past the Gram pass of the job, which reads every tile twice; the job's first read
        # is returned as its start
        reads = []
        for _ in range(40_000):
            reads = self.requests_since(0, since, write=False, traffic_class=TILE_READ_CLASS)
            if len(reads) > (2 * job + 1) * setup.frames * tiles:
                return reads[2 * job * setup.frames * tiles].cycle - 1
            await RisingEdge(self.dut.clk)
        raise AssertionError(f"watchdog: job {job} did not reach its projection")


@pyuvm.test()
class FilteredClearOneBlock(FilteredClear):
    expected_cycles = 21_700


@pyuvm.test()
class FilteredClearTwoBlocks(FilteredClear):
    expected_cycles = 21_700
    buffer_blocks = 2


@pyuvm.test()
class FilteredClearAtRingStatus(FilteredClear):
    # one frame per ring buffer and no bus stall; run cleared just after a frame burst, while its status word
    # is due
    expected_cycles = 7_800
    offsets = ((0, 0), (0, 2), (0, 5), (0, 9))

    def setup(self):
        setup = super().setup()
        setup.frames_per_buffer = 1
        setup.rebuild_programs()
        return setup

    def slow_responses(self, setup):
        return []

    async def wait_trigger(self, setup, since, tiles, job):
        for _ in range(40_000):
            if len(self.requests_since(0, since, write=True, traffic_class=FRAME_CLASS)) > 6:
                return since
            await RisingEdge(self.dut.clk)
        raise AssertionError("watchdog: fewer than seven frames written")


@pyuvm.test()
class ConfigWriteAtStop(ActiveTest):
    # a context that is never admitted has its first descriptor read held by the memory across its run clear;
    # DEMOD is written from two cycles before the stopped cause to six after it
    expected_cycles = 11_900
    monitored = (3,)
    hold = 300
    offsets = range(-5, 10)

    async def scenario(self):
        setup = active_setup(3, 1, weight_acq=0)
        self.memory.slow_down(reads=[(setup.base, setup.base + DESCRIPTOR_SPAN, self.hold)])
        self.start_monitor()
        self.monitor.clear_delay = 40
        self.add_context(setup)
        await self.host.program(setup)
        demod = REGMAP.context["DEMOD"]
        address = REGMAP.context_address(3, "DEMOD")

        # the stopped cause and the write handshake against the issue of the held read
        delay = None
        lead = None
        outcomes = []
        for number, offset in enumerate([None] + list(self.offsets)):
            since = self.monitor.cycle
            await self.host.run(3)
            read = await self.wait_request(3, self.memory.cycle, "descriptor read", write=False,
                                           traffic_class=DESCRIPTOR_CLASS)
            issue = self.monitor.cycle - (self.memory.cycle - read.cycle)
            await ClockCycles(self.dut.clk, 40)
            await self.host.stop(3)
            value = demod.pack(step=4096 + number, sum_shift=2, out_shift=5)
            if offset is None:
                stop = await self.monitor.wait_stop(3, since, cycles=self.hold + 400)
                if stop is None:
                    raise AssertionError("no stopped cause after the held descriptor read was answered")
                delay = stop - issue
                start = self.monitor.cycle
                await self.host.write(address, value, expect=None)
                await RisingEdge(self.dut.clk)
                lead = self.monitor.config[3][-1].cycle - start
            else:
                while self.monitor.cycle < issue + delay + offset - lead:
                    await RisingEdge(self.dut.clk)
                response = await self.host.write(address, value, expect=None)
                await RisingEdge(self.dut.clk)
                stop = await self.monitor.wait_stop(3, since, cycles=self.hold + 400)
                written = self.monitor.config[3][-1]
                seen = await self.host.read(address)
                if stop is None:
                    self.errors.append(f"offset {offset}: no stopped cause")
                    continue
                taken = response == 0
                outcomes.append((written.cycle - stop, taken))
                if taken != (seen == value):
                    self.errors.append(f"DEMOD write {written.cycle - stop} cycles after the stopped cause answered "
                                       f"{response} and reads {seen:#x} after a write of {value:#x}")
                if not taken and response != AXI_SLVERR:
                    self.errors.append(f"DEMOD write answered {response}, expected OKAY or SLVERR")
            await self.monitor.wait_fall(3, since)
            await ClockCycles(self.dut.clk, 60)

        outcomes.sort()
        self.logger.info(f"DEMOD writes (cycles after the stopped cause, taken): {outcomes}")
        reached = {d for d, _ in outcomes}
        missing = [d for d in range(-2, 7) if d not in reached]
        if missing:
            self.errors.append(f"no DEMOD write landed at {missing} cycles after the stopped cause")
        flags = [taken for _, taken in outcomes]
        if flags != sorted(flags):
            self.errors.append(f"refused and taken DEMOD writes are not separated by one boundary: {outcomes}")
        # a write executes in the cycle after its handshake and the write of the falling cycle is refused; the
        # cause shows on irq in the cycle after the fall, or one later where its pulse follows the fall
        for d, taken in outcomes:
            if d <= -3 and taken or d >= -1 and not taken:
                self.errors.append(f"DEMOD write {d} cycles after the stopped cause {'taken' if taken else 'refused'}")


@pyuvm.test()
class ClearWithSlowDescriptors(ActiveTest):
    # one-angle groups on an 8x8 grid, one descriptor per ring block, every descriptor read answered 700 cycles
    # after its issue, so frames are dropped under the stream hold limit while groups are still admitted; after
    # 3,000 cycles RUN is cleared the given cycles before the answer of a held ring descriptor read (after it
    # where negative)
    expected_cycles = 32_700
    monitored = (0,)
    hold = 700
    offsets = (400, 60, 4, -3, -12, -40)

    async def scenario(self):
        # sixteen one-descriptor blocks fill the descriptor area below the image program
        setup = looped(active_setup(0, 1, ring_block=1, ring_buffers=16))
        self.memory.slow_down(reads=[(setup.base, setup.base + DESCRIPTOR_SPAN, self.hold)])
        self.start_monitor()
        self.add_context(setup)
        await self.host.program(setup)
        for offset in self.offsets:
            dropped = await self.host.read_context(0, "FRAMES_DROPPED")
            await self.host.run(0)
            await ClockCycles(self.dut.clk, 3_000)
            read = await self.wait_request(0, self.memory.cycle, "descriptor read", write=False,
                                           traffic_class=DESCRIPTOR_CLASS)
            while self.memory.cycle < read.cycle + self.hold - offset:
                await RisingEdge(self.dut.clk)
            before = self.board.cycle
            dropped = await self.host.read_context(0, "FRAMES_DROPPED") - dropped
            fall = await self.stop_and_settle(0)
            late = [g for g in self.board.grants if g.ctx == 0 and g.cycle > before]
            self.logger.info(f"offset {offset}: {dropped} frames dropped before the clear, {len(late)} groups "
                             f"granted after it, ACTIVE read clear at cycle {fall}")
            if not dropped:
                self.errors.append(f"offset {offset}: no frame dropped under the stream hold limit before the clear")
