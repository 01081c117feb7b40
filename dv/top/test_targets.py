import cocotb
import pyuvm
from cocotb.triggers import ClockCycles

from cutoff_top import CutoffMixin
from filtered import FilteredMixin, rebuild_images
from targets import (BUSY_TARGET, SHARE_TOLERANCE, START_LIMIT, TargetTest, group_cost, looped, shares,
                     small_acq, snapshot, steady_setup)
from tb import cover_scenario
from ysr_model import cutoff, memory
from ysr_model.cutoff import Adapt

ACQ_WEIGHTS = {0: 1, 1: 2, 2: 4, 3: 8}
QUICK_START = 8


@pyuvm.test()
class BeamformerBusy(TargetTest):
    window = 50_000
    ring_frames = 16
    busy_limit = BUSY_TARGET

    def prepare(self, setups):
        pass

    def measured(self, setups):
        return list(setups)

    async def scenario(self):
        cover_scenario("target_busy")
        self.cycle_limit = 700_000
        self.board.max_start_delay = START_LIMIT
        self.board.rng.seed(self.seed)
        setups = {ctx: steady_setup(ctx, small_acq(16, 16, 3), frames=8, hop=4, ring_frames=self.ring_frames,
                                    sweeps=2)
                  for ctx in range(8)}
        cost = group_cost(setups[0])
        await self.host.write_global("QUANTUM", cost)
        self.prepare(setups)
        await self.start_all(setups.values())

        # rings filled and released at least once
        # a context that loses its own frames under the stream hold limit never fills its ring
        async def filled():
            for ctx in self.measured(setups):
                setup = setups[ctx]
                if await self.host.read_context(ctx, "FRAMES_WRITTEN") < setup.ring_frames:
                    return False
                if await self.host.read_context(ctx, "JOBS_DONE") < 1:
                    return False
            return True

        await self.wait_for(filled, "every ring filled and one job done in every context", 600_000, step=4096)
        self.record(f"rings filled at board cycle {self.board.cycle}")

        await self.clear_counters()
        mark = len(self.board.grants)
        await ClockCycles(self.dut.clk, self.window)
        seen = await snapshot(self.host, setups)
        busy = seen.bf_busy / seen.cycles
        groups = seen.bf_busy / cost
        idle = (seen.cycles - seen.bf_busy) / groups if groups else float("inf")
        self.record(f"BF_BUSY {seen.bf_busy} of CYCLES {seen.cycles}: {100 * busy:.1f}% busy, "
                    f"{groups:.1f} groups, {idle:.1f} idle cycles per group")
        self.record(f"SVD_BUSY {seen.svd_busy} of CYCLES {seen.cycles}: {100 * seen.svd_busy / seen.cycles:.1f}%")
        jobs = sum(values["JOBS_DONE"] for values in seen.contexts.values())
        self.record(f"jobs done in the window: {jobs}")
        if busy < self.busy_limit:
            self.errors.append(f"beamformer busy {100 * busy:.1f}% in steady state, limit {100 * self.busy_limit:.1f}%")
        for ctx in self.measured(setups):
            if not seen.contexts[ctx]["JOBS_DONE"]:
                self.errors.append(f"context {ctx} finished no SVD job in the window, so it was not in steady state")
        self.check_clean(seen, contexts=self.measured(setups))
        self.check_start_latency(mark)
        self.check_wait_bound(seen, setups, cost, self.measured(setups))


@pyuvm.test()
class FairnessBeamformer(TargetTest):
    warm_groups = 60
    window_groups = 600
    sample_cycles = 1024
    share_limit = SHARE_TOLERANCE

    async def scenario(self):
        cover_scenario("target_fairness")
        self.cycle_limit = 900_000
        self.board.max_start_delay = QUICK_START
        self.board.rng.seed(self.seed)
        # four angles, because with one the SVD engine and not the beamformer sets the pace
        cfg = small_acq(8, 8, 4, samples=48)
        setups = {ctx: steady_setup(ctx, cfg, frames=8, hop=8, ring_frames=64, sweeps=1, weight_acq=weight,
                                    weight_svd=weight)
                  for ctx, weight in ACQ_WEIGHTS.items()}
        quantum = group_cost(setups[0])
        await self.host.write_global("QUANTUM", quantum)
        await self.start_all(setups.values())
        angles = cfg.angle_count
        await self.wait_grants(self.warm_groups * angles, "warm-up groups", 200_000)

        jobs_before = {ctx: await self.host.read_context(ctx, "JOBS_DONE") for ctx in setups}
        await self.clear_counters()
        mark = len(self.board.grants)

        # ring headroom, to confirm that the beamformer and not the SVD engine set the pace
        fewest_free = {ctx: setup.ring_frames for ctx, setup in setups.items()}
        while len(self.board.grants) < mark + self.window_groups * angles:
            await ClockCycles(self.dut.clk, self.sample_cycles)
            for ctx, setup in setups.items():
                jobs = jobs_before[ctx] + await self.host.read_context(ctx, "JOBS_DONE")
                held = self.groups_granted(ctx) + 1 - setup.hop * jobs
                fewest_free[ctx] = min(fewest_free[ctx], setup.ring_frames - held)
        seen = await snapshot(self.host, setups)

        served = {ctx: values["PIXEL_FIRINGS"] for ctx, values in seen.contexts.items()}
        self.record(f"PIXEL_FIRINGS {served} over {sum(served.values()) // quantum} groups, "
                    f"BF_BUSY {100 * seen.bf_busy / seen.cycles:.1f}%, SVD_BUSY {100 * seen.svd_busy / seen.cycles:.1f}%")
        for ctx, (share, expected, deviation) in shares(served, ACQ_WEIGHTS).items():
            self.record(f"context {ctx} weight {ACQ_WEIGHTS[ctx]}: share {share:.4f}, expected {expected:.4f}, "
                        f"deviation {100 * deviation:+.2f}%, fewest free ring frames {fewest_free[ctx]}")
            if abs(deviation) > self.share_limit:
                self.errors.append(f"context {ctx} pixel-firing share {share:.4f} is {100 * deviation:+.1f}% from "
                                   f"{expected:.4f}")
            if fewest_free[ctx] < 1:
                self.errors.append(f"context {ctx} ran out of ring frames in the window, so the beamformer was not "
                                   f"the bottleneck")
        self.check_clean(seen)
        self.check_start_latency(mark)
        self.check_wait_bound(seen, setups, quantum)


@pyuvm.test()
class FairnessSvd(TargetTest):
    warm_jobs = 24
    window_jobs = 300
    sample_cycles = 4096
    engine_floor = 0.95
    share_limit = SHARE_TOLERANCE
    run_cycles = 900_000
    window_cycles = 800_000

    async def window_closed(self, jobs):
        return sum(jobs.values()) >= self.window_jobs and min(jobs.values()) >= 1

    async def check_window(self, seen):
        pass

    async def scenario(self):
        cover_scenario("target_fairness")
        self.cycle_limit = self.run_cycles
        self.board.max_start_delay = QUICK_START
        self.board.rng.seed(self.seed)
        cfg = small_acq(8, 8, 1, samples=48)
        setups = {ctx: steady_setup(ctx, cfg, frames=8, hop=4, ring_frames=32, sweeps=1, weight_acq=weight,
                                    weight_svd=weight, tolerance=0)
                  for ctx, weight in ACQ_WEIGHTS.items()}
        await self.host.write_global("QUANTUM", group_cost(setups[0]))
        await self.start_all(setups.values())

        async def jobs_done(count):
            values = [await self.host.read_context(ctx, "JOBS_DONE") for ctx in setups]
            return sum(values) >= count and min(values) >= 1

        async def warm():
            return await jobs_done(self.warm_jobs)

        await self.wait_for(warm, f"{self.warm_jobs} warm-up jobs", 400_000, step=self.sample_cycles)
        await self.clear_counters()

        async def measured():
            return await self.window_closed({ctx: await self.host.read_context(ctx, "JOBS_DONE") for ctx in setups})

        await self.wait_for(measured, f"{self.window_jobs} measured jobs", self.window_cycles,
                            step=self.sample_cycles)
        seen = await snapshot(self.host, setups)

        served = {ctx: values["SVD_CYCLES"] for ctx, values in seen.contexts.items()}
        jobs = {ctx: values["JOBS_DONE"] for ctx, values in seen.contexts.items()}
        engine = seen.svd_busy / seen.cycles
        self.record(f"SVD_CYCLES {served}, JOBS_DONE {jobs}, SVD_BUSY {100 * engine:.1f}%, "
                    f"BF_BUSY {100 * seen.bf_busy / seen.cycles:.1f}% over {seen.cycles} cycles")
        for ctx, (share, expected, deviation) in shares(served, ACQ_WEIGHTS).items():
            self.record(f"context {ctx} weight {ACQ_WEIGHTS[ctx]}: share {share:.4f}, expected {expected:.4f}, "
                        f"deviation {100 * deviation:+.2f}%")
            if abs(deviation) > self.share_limit:
                self.errors.append(f"context {ctx} SVD share {share:.4f} is {100 * deviation:+.1f}% from "
                                   f"{expected:.4f}")
        if engine < self.engine_floor:
            self.errors.append(f"SVD engine busy {100 * engine:.1f}% of the window, below "
                               f"{100 * self.engine_floor:.0f}%, so it was not the bottleneck")
        self.check_clean(seen)
        await self.check_window(seen)


class ExtendedWindow:
    # the window of FairnessSvd, held open until the context with an extension has enough jobs of its own
    extended_ctx = 0
    extended_jobs = round(1 / SHARE_TOLERANCE)
    run_cycles = 1_500_000
    window_cycles = 1_300_000

    def build_phase(self):
        super().build_phase()
        self.common_window = None

    def enough_jobs(self, jobs):
        return jobs[self.extended_ctx] >= self.extended_jobs

    async def window_closed(self, jobs):
        if not await super().window_closed(jobs):
            return False
        if self.common_window is None:
            self.common_window = await snapshot(self.host, jobs)
        return self.enough_jobs(jobs)

    def record_windows(self, seen):
        early = self.common_window
        served = {ctx: values["SVD_CYCLES"] for ctx, values in early.contexts.items()}
        jobs = {ctx: values["JOBS_DONE"] for ctx, values in early.contexts.items()}
        deviations = ", ".join(f"{100 * deviation:+.2f}%" for _, _, deviation in shares(served, ACQ_WEIGHTS).values())
        self.record(f"at {sum(jobs.values())} jobs (JOBS_DONE {jobs}, {early.cycles} cycles), not checked: "
                    f"deviations {deviations}")

        per_job = {ctx: values["SVD_CYCLES"] / values["JOBS_DONE"] for ctx, values in seen.contexts.items()}
        self.record("SVD cycles per job " + ", ".join(f"{ctx}: {cycles:.0f}" for ctx, cycles in per_job.items()))


@pyuvm.test()
class FairnessSvdFiltered(FilteredMixin, ExtendedWindow, FairnessSvd):
    # context 0 writes its filtered ensemble and velocity. Of the four it has the smallest share, so its longer
    # jobs put it furthest off that share when the window cuts one of them. The window runs on until it has 20
    # jobs of its own, so that one job is at most 5% of its share. Its longer jobs leave it about 14 of the 300
    # jobs of FairnessSvd, whose figure there is recorded as well.
    extended_ctx = 0

    async def start_all(self, setups):
        await self.start_all_looped(setups, self.extended_ctx)

    async def check_window(self, seen):
        self.record_windows(seen)

        # read after the window, when the last job's block may still wait for its write responses
        ctx = self.extended_ctx
        setup = self.setups[ctx]
        tiles = memory.frame_bytes(setup.pixels) // memory.TILE_BYTES
        done = seen.contexts[ctx]["JOBS_DONE"]
        counts = {name: await self.host.read_context(ctx, name)
                  for name in ("BLOCKS_WRITTEN", "BLOCKS_DROPPED", "VELOCITIES_SKIPPED", "IMAGES_DROPPED")}
        self.record(f"context {ctx}: " + ", ".join(f"{name} {value}" for name, value in counts.items())
                    + f" for {done} jobs of {tiles} tiles")
        if counts["BLOCKS_WRITTEN"] < (done - 1) * tiles:
            self.errors.append(f"context {ctx} BLOCKS_WRITTEN {counts['BLOCKS_WRITTEN']} for {done} jobs of "
                               f"{tiles} tiles")
        for name in ("BLOCKS_DROPPED", "VELOCITIES_SKIPPED", "IMAGES_DROPPED"):
            if counts[name]:
                self.errors.append(f"context {ctx} {name} = {counts[name]} with its filtered program looped")


@pyuvm.test()
class FairnessSvdFilteredHeavy(FairnessSvdFiltered):
    # The extension on the weight-8 context, which takes 8/15 of the engine and so has about 135 of the 300
    # jobs. One of its jobs is then under 1% of its share, and its own count never holds the window open. The
    # weight-1 context is the one a cut job moves most, so the window closes once every context has 20 jobs.
    extended_ctx = 3

    def enough_jobs(self, jobs):
        return min(jobs.values()) >= self.extended_jobs


# LO, LO_MAX and HI of the context with the adaptive cutoffs: lo is 1 or 2 and hi 2 to 4
CUTOFF_BOUNDS = (1, 2, 4)
RECORD_POLL_CYCLES = 1024


@pyuvm.test()
class FairnessSvdCutoff(CutoffMixin, ExtendedWindow, FairnessSvd):
    # context 0 chooses its cutoffs with every test enabled. Its pass, scan and record lengthen its jobs, and
    # as in FairnessSvdFiltered the window runs on until it has 20 jobs of its own.
    extended_ctx = 0

    def build_phase(self):
        super().build_phase()
        self.decisions = []
        self.jobs_before = 0

    async def clear_counters(self):
        # a job done between this read and the clear is counted in neither, which only loosens the record count
        self.jobs_before = await self.host.read_context(self.extended_ctx, "JOBS_DONE")
        await super().clear_counters()

    async def start_all(self, setups):
        setups = list(setups)
        for setup in setups:
            if setup.ctx == self.extended_ctx:
                setup.lo, lo_max, setup.hi = CUTOFF_BOUNDS
                setup.adapt = Adapt(depth=True, doppler=True, floor=True, lo_max=lo_max, clutter_depth=100,
                                    floor_depth=cutoff.FLOOR_DEPTH_MAX, noise_margin=24, doppler_threshold=1600)
                rebuild_images(setup, cutoff.record_bytes(setup.frames))
                looped(setup)
        for setup in setups:
            self.add_context(setup)
            self.load_images(setup)
            await self.host.program(setup)
            if setup.ctx == self.extended_ctx:
                await self.program_cutoff(setup)
        for setup in setups:
            await self.host.run(setup.ctx)
        cocotb.start_soon(self.collect_records(self.setups[self.extended_ctx]))

    async def collect_records(self, setup):
        # The image program is looped, so each record is checked once its status word is written and then
        # cleared with the status, before the program comes round to the buffer again. A written status word is
        # never zero.
        buffers = len(setup.images)
        while True:
            await ClockCycles(self.dut.clk, RECORD_POLL_CYCLES)
            while True:
                index = len(self.decisions) % buffers
                status = setup.image_program.buffer_address(index) + 12
                if not self.memory.read_word(status):
                    break
                self.check_collected(setup, index)
                offset = cutoff.record_offset(setup.pixels, False)
                self.memory.write_bytes(setup.images[index].address + offset,
                                        bytes(cutoff.record_bytes(setup.frames)))
                self.memory.write_bytes(status, bytes(4))

    def check_collected(self, setup, index):
        number = len(self.decisions)
        record = self.read_record(setup, index)
        if record.frames != setup.frames:
            self.errors.append(f"context {setup.ctx} job {number}: record N = {record.frames}, expected "
                               f"{setup.frames}")
        for problem in cutoff.check_record(record, setup.lo, setup.hi, setup.adapt):
            self.errors.append(f"context {setup.ctx} job {number}: {problem}")
        self.check_status(setup, index)
        self.decisions.append((record.lo, record.hi))

    async def check_window(self, seen):
        self.record_windows(seen)
        setup = self.setups[self.extended_ctx]
        jobs = self.jobs_before + seen.contexts[setup.ctx]["JOBS_DONE"]

        async def every_record():
            return len(self.decisions) >= jobs

        await self.wait_for(every_record, f"the records of the {jobs} jobs of context {setup.ctx}", 20_000, step=256)
        chosen = {}
        for pair in self.decisions:
            chosen[pair] = chosen.get(pair, 0) + 1
        self.record(f"context {setup.ctx}: {len(self.decisions)} records checked, lo and hi chosen "
                    + ", ".join(f"{pair} {count} times" for pair, count in sorted(chosen.items())))

        # drops and skips in every context, read after the window, and the cutoffs of the others
        for ctx, other in self.setups.items():
            counts = {name: await self.host.read_context(ctx, name) for name in ("IMAGES_DROPPED", "RECORDS_SKIPPED")}
            self.record(f"context {ctx}: " + ", ".join(f"{name} {value}" for name, value in counts.items()))
            for name, value in counts.items():
                if value:
                    self.errors.append(f"context {ctx} {name} = {value}")
            if ctx != setup.ctx:
                await self.check_chosen(other, (other.lo, other.hi))
