import random

import numpy as np
import pyuvm
from cocotb.regression import Test, TestGenerator
from cocotb.triggers import ClockCycles
from cocotbext.axi import AxiStreamFrame

from tb import TopTest, cover_scenario
from regmap import EVENT_WINDOW, IRQ_FIRING_LOST, IRQ_IMAGE_DONE, IRQ_PACKET_DISCARDED
from scene import IMAGE_DATA_OFFSET, RING_DATA_OFFSET, ContextSetup, default_acq
from targets import TargetTest, group_cost, small_acq, steady_setup
import test_top_multi_filtered
from ysr_model import acq, memory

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
    expected_cycles = 37_800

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

        for setup in (first, second):
            await self.host.stop(setup.ctx)

        async def stopped():
            return not any([(await self.host.control(setup.ctx))["active"] for setup in (first, second)])

        await self.wait_for(stopped, "both contexts inactive", 100_000, step=256)
        for setup in (first, second):
            await self.check_group_counters(setup.ctx)


@pyuvm.test()
class IsolationFlood(MultiContextTest):
    expected_cycles = 27_200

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
        await self.check_group_counters(QUIET)


@pyuvm.test()
class IsolationKill(MultiContextTest):
    expected_cycles = 27_800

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
        self.note_kill(NOISY, state["event"])
        if state["event"] != EVENT_WINDOW:
            self.errors.append(f"context {NOISY} event {state['event']:#x}, expected window")
        await self.wait_frames(quiet, 8)
        await self.wait_images(quiet, 1)
        await self.compare_with_solo(quiet, solo_frames, solo_images)
        quiet_state = await self.host.control(QUIET)
        if quiet_state["dead"]:
            self.errors.append(f"context {QUIET} died with its neighbour")
        self.check_credits([QUIET, NOISY], doomed=[NOISY])
        await self.check_group_counters(QUIET)


@pyuvm.test()
class RunClearedWhileOtherFilters(MultiContextTest):
    expected_cycles = 39_600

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
        await self.check_group_counters(NOISY)


@pyuvm.test()
class BackToBackFlood(MultiContextTest):
    # bursts of one-beat unmatched packets, each burst longer than an eight-entry event queue, between
    # overlong firings of a flooding context and the packets of two quiet contexts
    expected_cycles = 27_200
    bursts = 12
    burst_packets = 40
    gap = 900

    async def scenario(self):
        cover_scenario("flood_burst")
        quiet = [ContextSetup(QUIET, frames=8, hop=8, hi=8, ring_frames=16),
                 ContextSetup(3, frames=8, hop=8, hi=8, ring_frames=16)]
        noisy = ContextSetup(NOISY, ring_frames=16)
        self.board.plan.rate = 1.0
        self.board.plan.kinds = ("overlong",)
        self.board.plan.contexts = (NOISY,)
        self.board.rng.seed(self.seed)
        rng = random.Random(self.seed)
        users = [acq.rf_user(NOISY, 9), acq.rf_user(5, 0), acq.rf_user(QUIET, 7), acq.rf_user(3, 12)]
        for setup in quiet + [noisy]:
            await self.start_context(setup)

        sent = {}
        for _ in range(self.bursts):
            await ClockCycles(self.dut.clk, self.gap)
            # one user for the first half of a burst, then a mix, all queued at once so they go back to back
            first = rng.choice(users)
            for number in range(self.burst_packets):
                user = first if number < self.burst_packets // 2 else rng.choice(users)
                beat = bytes(rng.getrandbits(8) for _ in range(64))
                await self.board.source.send(AxiStreamFrame(tdata=beat, tuser=[user]))
                sent[user >> 4] = sent.get(user >> 4, 0) + 1
        for setup in quiet:
            await self.wait_frames(setup, 8)
            await self.wait_images(setup, 1)
        for setup in quiet + [noisy]:
            await self.host.stop(setup.ctx)

        async def stopped():
            return not any([(await self.host.control(setup.ctx))["active"] for setup in quiet + [noisy]])

        await self.wait_for(stopped, "every context inactive", 100_000, step=256)
        await self.board.source.wait()
        await ClockCycles(self.dut.clk, 500)

        for setup in quiet:
            frames = self.check_frames(setup, required=8)
            self.check_images(setup, frames, required=1)
        result = self.check_credits([QUIET, 3, NOISY])
        overlong = len([g for g in self.board.grants if g.ctx == NOISY and g.fault == "overlong"
                        and g.end_cycle >= 0])
        self.logger.info(f"one-beat packets {sent}, overlong firings {overlong}, model lost {result.lost}, "
                         f"discarded {result.discarded}")
        if not overlong:
            self.errors.append("no overlong firing was sent")
        for ctx in (QUIET, 3, 5):
            if result.discarded.get(ctx, 0) != sent.get(ctx, 0) or result.lost.get(ctx, 0):
                self.errors.append(f"context {ctx}: model counts {result.discarded.get(ctx, 0)} discarded and "
                                   f"{result.lost.get(ctx, 0)} lost for {sent.get(ctx, 0)} unmatched packets")
        await self.check_ingress_counters(result, [QUIET, 3, NOISY, 5])
        for setup in quiet + [noisy]:
            await self.check_group_counters(setup.ctx)


@pyuvm.test()
class AllContextFaults(MultiContextTest):
    # every context fires small groups with its own faulty firings; frames and counters of each must match
    expected_cycles = 41_700
    groups = 10

    async def scenario(self):
        cover_scenario("credits")
        await self.host.write_global("FIRE_TIMEOUT", 3000)
        self.board.fire_timeout = 3000
        self.board.plan.rate = 0.15
        self.board.plan.kinds = ("short", "misorder", "skip")
        self.board.plan.contexts = tuple(range(8))
        self.board.rng.seed(self.seed)
        setups = [ContextSetup(ctx, default_acq(channels=16, samples=48, cols=8, rows=8), ring_frames=16)
                  for ctx in range(8)]
        for setup in setups:
            await self.start_context(setup)

        async def enough():
            return all(len([g for g in self.board.grants if g.ctx == ctx and g.angle == 0]) >= self.groups
                       for ctx in range(8))

        await self.wait_for(enough, f"{self.groups} groups of every context", 300_000, step=256)
        for setup in setups:
            await self.host.stop(setup.ctx)

        async def stopped():
            return not any([(await self.host.control(ctx))["active"] for ctx in range(8)])

        await self.wait_for(stopped, "every context inactive", 100_000, step=256)
        await self.board.source.wait()
        await ClockCycles(self.dut.clk, 4000)

        result = self.check_credits(list(range(8)))
        for setup in setups:
            frames = self.check_model_frames(setup, result)
            self.check_images(setup, frames, required=0)
        await self.check_ingress_counters(result, list(range(8)))
        for ctx in range(8):
            await self.check_group_counters(ctx)
        kinds = {kind: len([g for g in self.board.grants if g.fault == kind]) for kind in self.board.plan.kinds}
        self.logger.info(f"faults {kinds}, model lost {result.lost}, discarded {result.discarded}")


@pyuvm.test()
class RestartJobOrder(TargetTest):
    # context 0 is stopped while context 1 keeps the engine busy on its own, then run again beside it. Both
    # weights are 1, so jobs must alternate, apart from one tie that the lower context number wins.
    expected_cycles = 51_400
    before_jobs = 3
    alone_jobs = 12
    after_jobs = 12
    longest_run = 2

    async def scenario(self):
        cover_scenario("target_fairness")
        self.board.max_start_delay = 8
        self.board.rng.seed(self.seed)
        cfg = small_acq(8, 8, 1, samples=48)
        setups = {ctx: steady_setup(ctx, cfg, frames=8, hop=4, ring_frames=32, sweeps=1, tolerance=0)
                  for ctx in (0, 1)}
        await self.host.write_global("QUANTUM", group_cost(setups[0]))
        await self.start_all(setups.values())
        await self.wait_jobs(0, self.before_jobs)

        await self.host.stop(0)

        async def inactive():
            return not (await self.host.control(0))["active"]

        await self.wait_for(inactive, "context 0 inactive", 100_000, step=128)
        alone_from = await self.host.read_context(1, "JOBS_DONE")
        await self.wait_jobs(1, alone_from + self.alone_jobs)

        restart = self.memory.cycle
        jobs_before = await self.host.read_context(0, "JOBS_DONE")
        await self.host.run(0)
        await self.wait_jobs(0, jobs_before + self.after_jobs)

        order = self.job_order(setups, restart)
        self.record(f"jobs after the restart of context 0: {''.join(str(ctx) for ctx in order)}")
        first = order.index(0) if 0 in order else len(order)
        runs = []
        for ctx in order[first:]:
            if runs and runs[-1][0] == ctx:
                runs[-1][1] += 1
            else:
                runs.append([ctx, 1])
        longest = max((count for ctx, count in runs if ctx == 0), default=0)
        if longest > self.longest_run:
            self.errors.append(f"context 0 ran {longest} jobs in a row after its restart beside a backlogged "
                               f"context of the same weight, at most {self.longest_run} expected")
        if order[first:].count(1) < self.after_jobs - self.longest_run:
            self.errors.append(f"context 1 ran {order[first:].count(1)} jobs while context 0 ran "
                               f"{order[first:].count(0)} after its restart")
        await self.check_counters(1, frames_dropped=0, firings_lost=0, images_dropped=0)

    async def wait_jobs(self, ctx, count):
        async def done():
            return await self.host.read_context(ctx, "JOBS_DONE") >= count

        await self.wait_for(done, f"{count} jobs of context {ctx}", 300_000, step=512)

    def job_order(self, setups, cycle):
        # a job reads every tile of its ensemble twice, and jobs never overlap, so runs of tile reads of one
        # context give the job order; a run cut by the start cycle still counts its job
        reads = [r.ctx for r in self.memory.requests
                 if not r.write and r.traffic_class == 3 and r.cycle >= cycle and r.ctx in setups]
        order = []
        position = 0
        while position < len(reads):
            ctx = reads[position]
            length = 1
            while position + length < len(reads) and reads[position + length] == ctx:
                length += 1
            setup = setups[ctx]
            per_job = 2 * setup.frames * memory.frame_bytes(setup.pixels) // memory.TILE_BYTES
            order += [ctx] * -(-length // per_job)
            position += length
        return order


@pyuvm.test()
class BusLimitsAtTheirEnds(MultiContextTest):
    expected_cycles = 40_700

    # limits of 0 act as 1, and a read limit of 31 as 16; the second context's tile reads are answered
    # 200 cycles late, so its 2N reads of a job pile up against the limit
    async def scenario(self):
        cover_scenario("end_to_end")
        single = ContextSetup(QUIET, frames=8, hop=8, hi=8, ring_frames=16, bus_reads=0, bus_writes=0)
        wide = ContextSetup(NOISY, frames=16, hop=16, hi=16, ring_frames=32, bus_reads=31, bus_writes=31)
        self.memory.rng.seed(self.seed)
        self.memory.set_latency(0.3, 40)
        self.memory.slow_down(reads=[(wide.base + RING_DATA_OFFSET, wide.base + IMAGE_DATA_OFFSET, 200)])
        await self.start_context(single)
        await self.start_context(wide)
        await self.wait_images(single, 1)
        await self.wait_images(wide, 1)
        await ClockCycles(self.dut.clk, 200)

        for setup in (single, wide):
            dropped = await self.host.read_context(setup.ctx, "FRAMES_DROPPED")
            frames = self.check_frames(setup, allowed_skips=dropped, required=setup.frames - dropped)
            self.check_images(setup, frames, required=1)
        limits = {(QUIET, False): 1, (QUIET, True): 1, (NOISY, False): 16}
        seen = {key: self.memory.most_outstanding.get(key, 0) for key in limits}
        self.logger.info(f"most requests outstanding (context, write): {seen}")
        for (ctx, write), limit in limits.items():
            kind = "writes" if write else "reads"
            if seen[(ctx, write)] > limit:
                self.errors.append(f"context {ctx} had {seen[(ctx, write)]} {kind} outstanding, limit {limit}")
        if seen[(NOISY, False)] <= 8:
            self.errors.append(f"context {NOISY} never had more than {seen[(NOISY, False)]} reads outstanding, so "
                               f"the read limit was not reached")


@pyuvm.test()
class InterruptsPerContext(MultiContextTest):
    expected_cycles = 15_200

    # context 1 enables image done only and has one image buffer, so the cause is raised once; context 2
    # loses firings and context 5 receives unsolicited packets with every cause masked
    async def scenario(self):
        cover_scenario("isolation_flood")
        quiet = ContextSetup(QUIET, image_buffers=1, image_block=1, irq_enable=IRQ_IMAGE_DONE)
        noisy = ContextSetup(NOISY, irq_enable=0)
        self.board.plan.rate = 0.3
        self.board.plan.kinds = ("short",)
        self.board.plan.contexts = (NOISY,)
        self.board.plan.flood_every = 3
        self.board.plan.flood_user = (5 << 4) | 1
        self.board.rng.seed(self.seed)
        await self.start_context(quiet)
        await self.start_context(noisy)
        await self.wait_images(quiet, 1)

        async def noisy_causes():
            return (await self.host.read_context(NOISY, "FIRINGS_LOST")
                    and await self.host.read_context(5, "PACKETS_DISCARDED"))

        await self.wait_for(noisy_causes, "firings lost by context 2 and packets discarded for context 5", 100_000)
        await self.expect_interrupts(0b10, "with the image done cause of context 1 enabled")
        causes = {ctx: await self.host.read_context(ctx, "IRQ_CAUSE") for ctx in (NOISY, 5)}
        if causes[NOISY] & (IRQ_FIRING_LOST | IRQ_PACKET_DISCARDED) != IRQ_FIRING_LOST | IRQ_PACKET_DISCARDED:
            self.errors.append(f"context {NOISY} IRQ_CAUSE {causes[NOISY]:#x} lacks firing lost and packet discarded")
        if not causes[5] & IRQ_PACKET_DISCARDED:
            self.errors.append(f"context 5 IRQ_CAUSE {causes[5]:#x} lacks packet discarded")

        await self.host.write_context(QUIET, "IRQ_CAUSE", IRQ_IMAGE_DONE)
        await self.expect_interrupts(0, "after context 1's image done cause was cleared")
        await self.host.write_context(NOISY, "IRQ_ENABLE", IRQ_FIRING_LOST)
        await self.expect_interrupts(0b100, "with the firing lost cause of context 2 enabled")
        await self.host.write_context(NOISY, "IRQ_ENABLE", 0)
        await self.expect_interrupts(0, "with every cause of context 2 masked again")

    async def expect_interrupts(self, expected, when):
        await ClockCycles(self.dut.clk, 4)
        status = await self.host.read_global("IRQ_STATUS")
        irq = int(self.dut.irq.value)
        if status != expected or irq != bool(expected):
            self.errors.append(f"IRQ_STATUS {status:#x} and irq {irq} {when}, expected {expected:#x}")


# the filtered tests run in this suite; the test decorator leaves each test in the module that defines it
globals().update({name: test for name, test in vars(test_top_multi_filtered).items() if isinstance(test, (Test, TestGenerator))})
