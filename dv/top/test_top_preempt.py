import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

from preempt import FRAME_CLASS, IMAGE_CLASS, LONG, SHORT, PreemptMixin, long_setup, short_setup
from regmap import IRQ_DEAD, IRQ_RUN_REFUSED, IRQ_STOPPED, REGMAP
from targets import group_cost, looped, shares, small_acq, snapshot, steady_setup
from tb import TopTest
from ysr_model import cutoff, memory, preempt

SLACK_MAX = (1 << 24) - 1
REFUSE_SAVE = REGMAP.field("REFUSE_CAUSE", "SAVE").mask
EVENT_DATA_WRITE = 0x03
KILL_SETTLE = 20_000


class PreemptTest(PreemptMixin, TopTest):
    seed = 51

    def build_phase(self):
        super().build_phase()
        self.cycle_limit = 900_000

    async def wait_first_read(self, setup, since=0, cycles=200_000):
        await self.wait_requests(lambda: self.tile_reads(setup.ctx, since), f"first tile read of context {setup.ctx}",
                                 cycles)
        return self.tile_reads(setup.ctx, since)[0].cycle

    async def run_alone(self, setup):
        # the long context's first job with the feature's registers untouched
        self.board.stop_after[setup.ctx] = setup.frames
        await self.start_setups([setup], feature=False)
        outputs = await self.wait_job_outputs(setup)
        frames = self.check_frames(setup, required=setup.frames)
        self.check_record_decision(setup, 0)
        await self.host.stop(setup.ctx)
        await self.restart()
        return outputs, frames

    def check_record_decision(self, setup, number):
        if not setup.adapt.on:
            return
        for problem in cutoff.check_record(self.read_record(setup, number), setup.lo, setup.hi, setup.adapt):
            self.errors.append(f"context {setup.ctx} image {number}: {problem}")

    async def start_long_then_short(self, long, short, stop_after=None):
        # the short context starts once the long job reads its tiles, so that its ensembles are ready at the
        # long job's sweep boundaries
        if stop_after:
            self.board.stop_after.update(stop_after)
            self.board.stop_together = True
        self.add_context(short)
        self.load_images(short)
        await self.host.program(short)
        await self.program_context_preempt(short)
        await self.start_setups([long])
        cocotb.start_soon(self.watch_saves(long))
        await self.wait_first_read(long)
        await self.host.run(short.ctx)

    async def limit_saves(self, setup, count):
        while len(self.saves(setup)) < count:
            await ClockCycles(self.dut.clk, 4)
        await self.program_preempt(False)

    async def wait_inactive(self, ctx, cycles=KILL_SETTLE):
        async def inactive():
            return not (await self.host.control(ctx))["active"]

        await self.wait_for(inactive, f"context {ctx} inactive", cycles, step=32)


# preempted jobs bit-identical to the same job alone

class PreemptedJob(PreemptTest):
    saves_wanted = 1

    async def scenario(self):
        alone, _ = await self.run_alone(long_setup())

        long = long_setup()
        # One group per visit for each context, so that the short context's first ensemble is ready by the end of
        # the first sweep, and looped programs, so that the short context has a ready ensemble at every later
        # boundary. Its virtual time then lies within one short job of the long one's at each resume.
        short = looped(short_setup(hop=2))
        await self.host.write_global("QUANTUM", group_cost(long))
        await self.program_preempt(True, 0)
        cocotb.start_soon(self.limit_saves(long, self.saves_wanted))
        await self.start_long_then_short(long, short)
        seen = await self.wait_job_outputs(long)
        frames = self.check_frames(long, required=long.frames)
        self.compare_outputs(long, 0, seen, alone)
        self.check_record_decision(long, 0)

        saves = self.saves(long)
        restores = self.restores(long)
        wanted = min(self.saves_wanted, long.sweeps - 1)
        self.logger.info(f"{len(saves)} saves and {len(restores)} restores of the long job")
        if len(saves) != wanted:
            self.errors.append(f"{len(saves)} saves of the long job, the test needs {wanted}")
        if len(restores) != len(saves):
            self.errors.append(f"{len(restores)} restores for {len(saves)} saves")
        self.check_save_bursts(long, saves)
        self.check_restores(long, restores)
        self.check_saved_images(long, frames, 0, len(saves))
        self.check_resume_after_answer(long, saves, restores)
        await self.check_preempt_counters(long, len(saves), len(restores), 0)
        self.outcomes += ["preempted"] * len(saves) + ["last_sweep"]
        self.record_timing(long, saves, restores)

    def check_resume_after_answer(self, setup, saves, restores):
        # a suspended job is resumable only once its save has been answered
        answers = [cycle for cycle, _ in self.save_responses(setup.ctx)]
        issued = 0
        for number, (bursts, reads) in enumerate(zip(saves, restores)):
            issued += len(bursts)
            if len(answers) < issued:
                self.errors.append(f"context {setup.ctx} save {number}: not every burst answered")
                continue
            if reads[0].cycle <= answers[issued - 1]:
                self.errors.append(f"context {setup.ctx} restore {number} read at cycle {reads[0].cycle}, before "
                                   f"the last save response at {answers[issued - 1]}")

    def record_timing(self, setup, saves, restores):
        latency = self.latency(setup.ctx, preempt.SAVE_CLASS)
        save_limit = preempt.save_cycles_max(setup.frames, setup.bus_writes, latency)
        restore_limit = preempt.restore_cycles_max(setup.frames, setup.bus_reads, latency)
        for number, bursts in enumerate(saves):
            span = bursts[-1].cycle - bursts[0].cycle
            self.logger.info(f"save {number}: {span} cycles from first to last burst, figure {save_limit:.0f} at a "
                             f"write latency of {latency}")
        for number, reads in enumerate(restores):
            span = reads[-1].cycle - reads[0].cycle
            self.logger.info(f"restore {number}: {span} cycles from first to last read, figure {restore_limit:.0f}")
        return save_limit, restore_limit


@pyuvm.test()
class PreemptOnce(PreemptedJob):
    expected_cycles = 85_000
    saves_wanted = 1


@pyuvm.test()
class PreemptTwice(PreemptedJob):
    expected_cycles = 121_000
    saves_wanted = 2


@pyuvm.test()
class PreemptEverySweep(PreemptedJob):
    expected_cycles = 158_000
    saves_wanted = 99


# preemption off, or with nothing to preempt: identical to the run with the registers untouched

@pyuvm.test()
class PreemptOffIdentical(PreemptTest):
    expected_cycles = 160_000

    variants = [("untouched", None), ("enabled, nothing preemptible", (True, 0, False)),
                ("preemptible, disabled", (False, 0, True)), ("preemptible, slack at its maximum",
                                                              (True, SLACK_MAX, True))]

    async def one_run(self, variant):
        long = long_setup(outputs=False, sweeps=4)
        short = short_setup(hop=2)
        feature = variant is not None
        if feature:
            enable, slack, preemptible = variant
            long.preemptible = preemptible
            await self.program_preempt(enable, slack)
        for setup in (long, short):
            self.add_context(setup)
            self.load_images(setup)
            await self.host.program(setup)
            if feature:
                await self.program_context_preempt(setup)
        # the board and the memory draw from fresh generators at the run, so that the runs see one stimulus
        self.board.rng.seed(self.seed)
        self.memory.rng.seed(self.seed)
        origin = self.memory.cycle
        await self.host.run(long.ctx)
        await self.host.run(short.ctx)
        await self.wait_counter(long.ctx, "IMAGES_WRITTEN", 1)
        end = self.memory.cycle
        order = self.job_order([long, short])
        trace = [(r.cycle - origin, r.write, r.ident, r.address, r.length) for r in self.memory.requests
                 if r.cycle <= end]
        images = {(setup.ctx, number): self.memory.read_bytes(setup.images[number].address,
                                                              memory.image_bytes(setup.pixels))
                  for setup in (long, short) for number in range(self.images_done(setup))}
        self.check_frames(long, required=long.frames)
        await self.check_preempt_counters(long, 0, 0, 0)
        if self.saves(long) or self.restores(long):
            self.errors.append(f"{variant}: save or restore traffic without preemption")
        for setup in (long, short):
            await self.host.stop(setup.ctx)
        await self.restart()
        return order, trace, images, end - origin

    async def scenario(self):
        reference = None
        for name, variant in self.variants:
            order, trace, images, cycles = await self.one_run(variant)
            self.logger.info(f"{name}: {len(order)} images in {cycles} cycles, job order {order}")
            if variant is not None and variant[0] and variant[2]:
                self.outcomes.append("slack")
            if reference is None:
                if (LONG, 0) not in images:
                    self.errors.append(f"{name}: no image of context {LONG} to compare the other runs with")
                reference = (order, trace, images)
                continue
            if order != reference[0]:
                self.errors.append(f"{name}: job order {order}, untouched {reference[0]}")
            if trace != reference[1][:len(trace)] or len(trace) != len(reference[1]):
                first = next((k for k, (a, b) in enumerate(zip(trace, reference[1])) if a != b),
                             min(len(trace), len(reference[1])))
                self.errors.append(f"{name}: bus request {first} differs from the untouched run")
            for key, data in reference[2].items():
                if key not in images:
                    self.errors.append(f"{name}: context {key[0]} image {key[1]} not written")
                elif images[key] != data:
                    self.errors.append(f"{name}: context {key[0]} image {key[1]} differs from the untouched run")


# wait of a context that lies behind by more than the slack

@pyuvm.test()
class WaitWithinBound(PreemptTest):
    expected_cycles = 200_000

    async def one_run(self, enable):
        long = long_setup(outputs=False, sweeps=6, weight=1)
        short = short_setup(weight=8, hop=8)
        await self.program_preempt(enable, 0)
        await self.start_long_then_short(long, short)
        await self.wait_counter(long.ctx, "IMAGES_WRITTEN", 1)
        await ClockCycles(self.dut.clk, 200)
        figures = self.measure(long, short)
        self.check_frames(long, required=long.frames)
        for setup in (long, short):
            await self.host.stop(setup.ctx)
        await self.restart()
        return figures

    def measure(self, long, short):
        tiles = memory.frame_bytes(long.pixels) // memory.TILE_BYTES
        reads = self.tile_reads(long.ctx)
        gram_reads = long.frames * tiles
        start, gram_end, projection = reads[0].cycle, reads[gram_reads - 1].cycle, reads[gram_reads].cycle
        image_end = max(r.cycle for r in self.memory.requests_of(long.ctx, write=True, traffic_class=IMAGE_CLASS))
        # the short context's ensembles that became ready while the long job held the engine
        ready = self.frame_ready_cycles(short.ctx)
        starts = [r.cycle for r in self.tile_reads(short.ctx)]
        # a job reads its tiles twice, in the Gram pass and in the projection
        job_starts = starts[::2 * short.frames * (memory.frame_bytes(short.pixels) // memory.TILE_BYTES)]
        waits = []
        for k in range(len(job_starts)):
            last_frame = k * short.hop + short.frames - 1
            if last_frame >= len(ready):
                break
            became = ready[last_frame]
            if start <= became <= image_end:
                waits.append(job_starts[k] - became)
        return dict(start=start, gram=gram_end - start, solve=projection - gram_end, power=image_end - projection,
                    waits=waits, latency=self.latency(long.ctx, FRAME_CLASS))

    async def scenario(self):
        off = await self.one_run(False)
        on = await self.one_run(True)
        long = long_setup(outputs=False, sweeps=6)
        # phase lengths from the run without preemption; two sweep lengths cover the conversion and the ranking
        sweep = off["solve"] / long.sweeps
        first = off["gram"] + 2 * sweep
        last = off["power"] + 2 * sweep
        save = preempt.save_cycles_max(long.frames, long.bus_writes, max(on["latency"], off["latency"]))
        bound = preempt.wait_bound(first, sweep, save, last)
        worst_off = max(off["waits"], default=0)
        worst_on = max(on["waits"], default=0)
        self.logger.info(f"longest wait of the short context: {worst_off} cycles without preemption, {worst_on} "
                         f"with, bound {bound:.0f} (first {first:.0f}, sweep {sweep:.0f}, save {save:.0f}, last "
                         f"{last:.0f})")
        if not on["waits"]:
            self.errors.append("no ensemble of the short context became ready while the long job ran")
        if worst_on > bound:
            self.errors.append(f"the short context waited {worst_on} cycles with preemption, above T_wait {bound:.0f}")
        self.outcomes.append("preempted")


# save and restore at a long write and read latency

class LongLatency(PreemptTest):
    slow_latency = 100
    writes = 8

    async def scenario(self):
        # The short context has no ready ensemble yet at the end of the first sweep, so the job runs four sweeps
        # and ENABLE is cleared after the first save.
        long = long_setup(outputs=False, sweeps=4, writes=self.writes)
        short = short_setup(hop=8)
        area = (long.save_base, long.save_base + preempt.save_bytes(long.frames))
        self.memory.slow_down(reads=[(*area, self.slow_latency)], responses=[(*area, self.slow_latency)])
        await self.program_preempt(True, 0)
        cocotb.start_soon(self.limit_saves(long, 1))
        await self.start_long_then_short(long, short, stop_after={LONG: long.frames, SHORT: 16})
        await self.wait_counter(long.ctx, "IMAGES_WRITTEN", 1)
        frames = self.check_frames(long, required=long.frames)
        saves, restores = self.saves(long), self.restores(long)
        await self.check_outcome(long, frames, saves, restores)

    async def check_outcome(self, long, frames, saves, restores):
        measured = self.latency(long.ctx, preempt.SAVE_CLASS)
        if not preempt.save_cut(long.frames, self.writes, measured, per_burst=False):
            self.errors.append(f"a write latency of {measured} would not cut a save counted as one object, so the "
                               f"test shows nothing")
        if len(saves) != 1 or len(restores) != 1:
            self.errors.append(f"{len(saves)} saves and {len(restores)} restores, expected one of each")
            return
        await self.check_preempt_counters(long, 1, 1, 0)
        self.check_save_bursts(long, saves)
        self.check_restores(long, restores)
        self.check_saved_images(long, frames, 0, 1)
        save_span = saves[0][-1].cycle - saves[0][0].cycle
        restore_span = restores[0][-1].cycle - restores[0][0].cycle + measured
        save_limit = preempt.save_cycles_max(long.frames, long.bus_writes, measured)
        restore_limit = preempt.restore_cycles_max(long.frames, long.bus_reads, measured)
        self.logger.info(f"write latency {measured}: save {save_span} cycles from its first to its last burst "
                         f"(figure {save_limit:.0f}), restore {restore_span} cycles from its first read to its "
                         f"last answer (figure {restore_limit:.0f}), most save writes open "
                         f"{self.memory.most_outstanding.get((long.ctx, True))}")
        if save_span > save_limit:
            self.errors.append(f"save took {save_span} cycles, above the figure {save_limit:.0f}")
        if restore_span > restore_limit:
            self.errors.append(f"restore took {restore_span} cycles, above the figure {restore_limit:.0f}")
        self.outcomes += ["preempted", "last_sweep"]


@pyuvm.test()
class SaveAtLongLatency(LongLatency):
    expected_cycles = 25_000


# a save cut by slow write responses

@pyuvm.test()
class SaveCut(PreemptTest):
    expected_cycles = 70_000

    async def scenario(self):
        alone, _ = await self.run_alone(long_setup(writes=2))
        long = long_setup(writes=2)
        short = short_setup(hop=2)
        area = (long.save_base, long.save_base + preempt.save_bytes(long.frames))
        self.memory.slow_down(responses=[(*area, 600)])
        await self.program_preempt(True, 0)
        await self.start_long_then_short(long, short)
        seen = await self.wait_job_outputs(long)
        # frames of the long context that wait behind the slow save under its write limit can be cut
        self.check_frames(long, allowed_skips=long.ring_frames, required=long.frames)
        self.compare_outputs(long, 0, seen, alone)
        saves = self.saves(long)
        if len(saves) != 1:
            self.errors.append(f"{len(saves)} saves of the long job; the cut one must be the only one")
        elif len(saves[0]) >= preempt.save_chunks(long.frames):
            self.errors.append(f"the save issued all {len(saves[0])} bursts, so it was not cut")
        self.check_save_bursts(long, saves, complete=False)
        if self.restores(long):
            self.errors.append("the save area was read after a cut save")
        await self.check_preempt_counters(long, 0, 0, 1)
        self.outcomes += ["cut", "last_sweep"]
        self.faults.append("save_cut")


# a suspended job resumes with no ready ensemble of its context

@pyuvm.test()
class ResumeWithoutEnsemble(PreemptTest):
    expected_cycles = 21_000

    async def scenario(self):
        long = long_setup(outputs=False, sweeps=3)
        short = short_setup(hop=8)
        # The board stops the contexts together, so the long context keeps firing until the short one has its
        # 16 frames. Admission at one group per visit for the long context and eight for the short one keeps
        # the long context well below the N + H frames of a second ensemble.
        long.weight_acq = 1
        short.weight_acq = 8
        await self.host.write_global("QUANTUM", group_cost(long))
        await self.program_preempt(True, 0)
        await self.start_long_then_short(long, short, stop_after={LONG: long.frames, SHORT: 16})
        await self.wait_counter(long.ctx, "IMAGES_WRITTEN", 1)
        frames = self.check_frames(long, required=long.frames)
        if len(frames) >= long.frames + long.hop:
            self.errors.append(f"context {long.ctx} wrote {len(frames)} frames, so a second ensemble was ready")
        restores = self.restores(long)
        if not restores:
            self.errors.append("the long job was not preempted, so the test shows nothing")
        await self.check_preempt_counters(long, len(restores), len(restores), 0)
        self.outcomes.append("preempted")


# run check of the save area

@pyuvm.test()
class SaveRunRefused(PreemptTest):
    expected_cycles = 20_000

    async def attempt(self, setup, save_base, writes, preemptible=True):
        setup.save_base = save_base
        setup.preemptible = preemptible
        setup.bus_writes = writes
        await self.host.write_context(setup.ctx, "BUS_LIMITS",
                                      REGMAP.context["BUS_LIMITS"].pack(reads=setup.bus_reads, writes=writes))
        await self.program_context_preempt(setup)
        await self.host.write_context(setup.ctx, "IRQ_CAUSE", 0xFFFFFFFF)
        requests = len(self.memory.requests)
        await self.host.write_context(setup.ctx, "CONTROL_SET", REGMAP.field("CONTROL_SET", "RUN").mask)
        cause = await self.host.read_context(setup.ctx, "REFUSE_CAUSE")
        state = await self.host.control(setup.ctx)
        refused = preempt.refuse_save(preemptible, save_base, setup.frames, setup.base, setup.limit, writes)
        where = f"SAVE_BASE {save_base:#x}, WRITES {writes}, PREEMPTIBLE {int(preemptible)}"
        if refused:
            irq = await self.host.read_context(setup.ctx, "IRQ_CAUSE")
            await ClockCycles(self.dut.clk, 200)
            if cause != REFUSE_SAVE or state["run"] or not irq & IRQ_RUN_REFUSED:
                self.errors.append(f"{where}: REFUSE_CAUSE {cause:#x}, run {state['run']}, IRQ_CAUSE {irq:#x}; "
                                   f"expected exactly the SAVE bit and no run")
            if len(self.memory.requests) != requests:
                self.errors.append(f"{where}: bus requests after a refused run set")
            self.faults.append("run_refused")
        else:
            if cause or not state["run"]:
                self.errors.append(f"{where}: refused with cause {cause:#x}")
            await self.host.stop(setup.ctx)
            await self.wait_inactive(setup.ctx)

    async def scenario(self):
        setup = long_setup(outputs=False)
        self.add_context(setup)
        await self.host.program(setup)
        area = preempt.save_bytes(setup.frames)
        await self.attempt(setup, setup.base + 0x80, 8)
        await self.attempt(setup, setup.limit - area + 256, 8)
        await self.attempt(setup, setup.base - 256, 8)
        await self.attempt(setup, setup.base, 1)
        await self.attempt(setup, setup.base, 0)
        await self.attempt(setup, setup.limit - area, 2)
        await self.attempt(setup, setup.base + 0x80, 1, preemptible=False)


# aborts and faults of a preempted job

class AbortTest(PreemptTest):
    point = None
    event = None
    kill = True
    restore_expected = False
    counters = (0, 0, 0)
    long_angles = 1

    async def solo_short(self):
        short = short_setup(hop=8)
        self.board.stop_after[SHORT] = 16
        await self.start_setups([short], feature=False)
        await self.wait_counter(SHORT, "IMAGES_WRITTEN", 2)
        images = [self.memory.read_bytes(short.images[k].address, memory.image_bytes(short.pixels)) for k in (0, 1)]
        self.check_images(short, self.check_frames(short, required=16), required=2)
        await self.host.stop(SHORT)
        await self.restart()
        return images

    async def scenario(self):
        alone = await self.solo_short()
        long = long_setup(outputs=False, sweeps=3, angles=self.long_angles)
        short = short_setup(hop=8)
        self.arm(long)
        await self.program_preempt(True, 0)
        groups = {SHORT: 16, LONG: long.frames if self.long_angles == 1 else long.ring_frames}
        await self.start_long_then_short(long, short, stop_after=groups)
        self.abort_cycle = await self.act(long)
        await self.settle(long)
        await self.wait_counter(SHORT, "IMAGES_WRITTEN", 2)
        for number, data in enumerate(alone):
            if self.memory.read_bytes(short.images[number].address, len(data)) != data:
                self.errors.append(f"context {SHORT} image {number} differs from its solo run")
        self.aborts.append(self.point)

    def arm(self, long):
        pass

    async def act(self, long):
        raise NotImplementedError

    async def settle(self, long):
        # the faulty context: dead with its event or stopped, no image, counters as the job's state gives them
        if self.kill:
            async def dead():
                return (await self.host.control(long.ctx))["dead"]

            await self.wait_for(dead, f"context {long.ctx} dead", 60_000, step=16)
            state = await self.host.control(long.ctx)
            if state["event"] != self.event:
                self.errors.append(f"context {long.ctx} EVENT {state['event']:#x}, expected {self.event:#x}")
            if not await self.host.read_context(long.ctx, "IRQ_CAUSE") & IRQ_DEAD:
                self.errors.append(f"context {long.ctx}: dead cause not raised")
            await self.host.stop(long.ctx)
        await self.wait_inactive(long.ctx)
        if not await self.host.read_context(long.ctx, "IRQ_CAUSE") & IRQ_STOPPED:
            self.errors.append(f"context {long.ctx}: stopped cause not raised")
        await self.check_counters(long.ctx, images_written=0, jobs_done=0)
        if self.memory.requests_of(long.ctx, write=True, traffic_class=4):
            self.errors.append(f"context {long.ctx} wrote image bursts for an aborted job")
        await self.check_preempt_counters(long, *self.counters)
        if self.kill:
            await self.host.write_context(long.ctx, "CONTROL_CLEAR", REGMAP.field("CONTROL_SET", "DEAD").mask)
            if (await self.host.control(long.ctx))["dead"]:
                self.errors.append(f"context {long.ctx}: dead did not clear")
        if not self.restore_expected and self.restores(long):
            self.errors.append(f"context {long.ctx}: save area read for a job that ends without a restore")

    def save_area(self, long, first=0, last=None):
        last = preempt.save_chunks(long.frames) if last is None else last
        return long.save_base + preempt.CHUNK_BYTES * first, long.save_base + preempt.CHUNK_BYTES * last

    async def wait_save(self, long):
        await self.wait_requests(lambda: self.saves(long), "first save burst", 200_000, step=1)

    async def wait_suspended(self, long):
        async def suspended():
            return await self.host.read_context(long.ctx, "PREEMPT_STATUS") == 1

        await self.wait_for(suspended, "PREEMPT_STATUS.SUSPENDED", 200_000, step=8)

    async def wait_answered(self, long):
        await self.wait_suspended(long)
        chunks = preempt.save_chunks(long.frames)
        await self.wait_requests(lambda: len(self.save_responses(long.ctx)) >= chunks, "save answered", 20_000,
                                 step=1)


@pyuvm.test()
class KillInSave(AbortTest):
    expected_cycles = 40_000
    point = "kill_save"
    event = preempt.EVENT_SAVE_WRITE

    def arm(self, long):
        self.memory.error_ranges.append((*self.save_area(long, 0, 1), "write"))

    async def act(self, long):
        await self.wait_save(long)
        self.faults.append("save_write")
        return self.memory.cycle


@pyuvm.test()
class ClearInSave(AbortTest):
    expected_cycles = 40_000
    point = "clear_save"
    kill = False

    async def act(self, long):
        await self.wait_save(long)
        await self.host.stop(long.ctx)
        return self.memory.cycle

    async def settle(self, long):
        await super().settle(long)
        if len(self.saves(long)[0]) >= preempt.save_chunks(long.frames):
            self.logger.info("every save burst was issued before the clear took effect")


@pyuvm.test()
class KillSuspendedUnanswered(AbortTest):
    expected_cycles = 40_000
    point = "kill_suspended_unanswered"
    event = preempt.EVENT_SAVE_WRITE
    counters = (1, 0, 0)

    def arm(self, long):
        last = preempt.save_chunks(long.frames)
        self.memory.error_ranges.append((*self.save_area(long, last - 1, last), "write"))
        self.memory.slow_down(responses=[(*self.save_area(long, last - 1, last), 3_000)])

    async def act(self, long):
        await self.wait_suspended(long)
        self.faults.append("save_write")
        return self.memory.cycle


@pyuvm.test()
class ClearSuspendedUnanswered(AbortTest):
    expected_cycles = 40_000
    point = "clear_suspended_unanswered"
    kill = False
    counters = (1, 0, 0)

    def arm(self, long):
        last = preempt.save_chunks(long.frames)
        self.memory.slow_down(responses=[(*self.save_area(long, last - 1, last), 3_000)])

    async def act(self, long):
        await self.wait_suspended(long)
        await self.host.stop(long.ctx)
        return self.memory.cycle

    async def settle(self, long):
        # the frames come back only once the save's writes have been answered
        await self.wait_inactive(long.ctx, cycles=KILL_SETTLE)
        inactive = self.memory.cycle
        answers = [cycle for cycle, _ in self.save_responses(long.ctx)]
        if len(answers) < preempt.save_chunks(long.frames) or inactive < answers[-1]:
            self.errors.append(f"context {long.ctx} inactive at cycle {inactive} before its save was answered")
        await super().settle(long)


@pyuvm.test()
class KillSuspendedAnswered(AbortTest):
    expected_cycles = 60_000
    point = "kill_suspended_answered"
    event = EVENT_DATA_WRITE
    counters = (1, 0, 0)
    long_angles = 4

    # a restore read here means the long job resumed before the frame write failed, so the kill never met the
    # job while it was suspended
    restore_expected = False

    async def act(self, long):
        await self.wait_answered(long)
        self.arm_cycle = self.memory.cycle
        self.memory.error_ranges.append((long.ring[0].address, long.ring[-1].address + long.ring[-1].req_count,
                                         "write"))
        return self.memory.cycle


@pyuvm.test()
class ClearSuspendedAnswered(AbortTest):
    expected_cycles = 40_000
    point = "clear_suspended_answered"
    kill = False
    counters = (1, 0, 0)

    async def act(self, long):
        await self.wait_answered(long)
        await self.host.stop(long.ctx)
        return self.memory.cycle


@pyuvm.test()
class KillInRestore(AbortTest):
    expected_cycles = 40_000
    point = "kill_restore"
    event = preempt.EVENT_RESTORE_READ
    restore_expected = True
    counters = (1, 1, 0)

    def arm(self, long):
        self.memory.error_ranges.append((*self.save_area(long, 2, 3), "read"))

    async def act(self, long):
        await self.wait_requests(lambda: self.restores(long), "first restore read", 200_000, step=1)
        self.faults.append("restore_read")
        return self.memory.cycle


@pyuvm.test()
class ClearInRestore(AbortTest):
    expected_cycles = 40_000
    point = "clear_restore"
    kill = False
    restore_expected = True
    counters = (1, 1, 0)

    async def act(self, long):
        await self.wait_requests(lambda: self.restores(long), "first restore read", 200_000, step=1)
        await self.host.stop(long.ctx)
        return self.memory.cycle


@pyuvm.test()
class SaveAreaOverwritten(AbortTest):
    expected_cycles = 40_000
    point = "kill_restore"
    event = preempt.EVENT_SAVE_HEADER
    restore_expected = True
    counters = (1, 1, 0)

    async def act(self, long):
        chunks = preempt.save_chunks(long.frames)
        while len(self.save_responses(long.ctx)) < chunks:
            await RisingEdge(self.dut.clk)
        sweeps = self.memory.read_word(long.save_base + 0x0C)
        self.memory.write_bytes(long.save_base + 0x0C, (sweeps + 1).to_bytes(4, "little"))
        self.faults.append("save_header")
        return self.memory.cycle


@pyuvm.test()
class ResetInSave(AbortTest):
    expected_cycles = 40_000
    point = "reset_save"

    async def act(self, long):
        await self.wait_save(long)
        await ClockCycles(self.dut.clk, 20)
        self.dut.rst_n.value = 0
        await ClockCycles(self.dut.clk, 8)
        self.dut.rst_n.value = 1
        first = cocotb.start_soon(self.host.read_context(long.ctx, "PREEMPT_STATUS"))
        if await first:
            self.errors.append("PREEMPT_STATUS read in the first cycle after reset is not zero")
        return self.memory.cycle

    async def scenario(self):
        alone = await self.solo_short()
        long = long_setup(outputs=False, sweeps=3)
        short = short_setup(hop=8)
        await self.program_preempt(True, 0)
        await self.start_long_then_short(long, short, stop_after={SHORT: 16, LONG: long.frames})
        reset_at = await self.act(long)
        for name in ("JOBS_SUSPENDED", "JOBS_RESUMED", "SAVES_CUT", "PREEMPT_STATUS", "PREEMPT_CFG", "SAVE_BASE"):
            for ctx in (LONG, SHORT):
                value = await self.host.read_context(ctx, name)
                if value != REGMAP.context[name].reset:
                    self.errors.append(f"context {ctx} {name} reads {value:#x} after reset")
        if await self.host.read_global("PREEMPT") != REGMAP.globals["PREEMPT"].reset:
            self.errors.append("PREEMPT not at its reset value after reset")

        # a fresh run of the short context alone, with the save area of the lost job still in memory
        self.board.reset_state(clear_history=True)
        self.board.stop_after.clear()
        self.board.stop_together = False
        self.board.stop_after[SHORT] = 16
        short = short_setup(hop=8)
        await self.start_setups([short], feature=False)
        await self.wait_counter(SHORT, "IMAGES_WRITTEN", 2)
        for number, data in enumerate(alone):
            if self.memory.read_bytes(short.images[number].address, len(data)) != data:
                self.errors.append(f"context {SHORT} image {number} differs from its solo run after the reset")
        if [r for r in self.restore_reads(LONG) if r.cycle > reset_at]:
            self.errors.append("the save area written before the reset was read after it")
        self.aborts.append(self.point)


# SVD shares with preemption

class PreemptFairness(PreemptTest):
    seed = 41
    weights = {0: 1, 1: 2, 2: 4, 3: 8}
    preemptible = (0, 1)
    warm_jobs = 24
    window_jobs = 300
    share_limit = 0.05
    sample_cycles = 4096
    window_cycles = 1_500_000

    async def scenario(self):
        self.board.max_start_delay = 8
        self.board.rng.seed(self.seed)
        cfg = small_acq(8, 8, 1, samples=48)
        setups = {}
        for ctx, weight in self.weights.items():
            setup = steady_setup(ctx, cfg, frames=8, hop=4, ring_frames=32, sweeps=2, weight_acq=weight,
                                 weight_svd=weight, tolerance=0)
            setup.adapt = cutoff.Adapt()
            setup.preemptible = ctx in self.preemptible
            setup.save_base = setup.base + 0xE0000
            setups[ctx] = looped(setup)
        await self.host.write_global("QUANTUM", group_cost(setups[0]))
        await self.program_preempt(True, 0)
        await self.start_setups(setups.values())

        async def jobs_done(count):
            values = [await self.host.read_context(ctx, "JOBS_DONE") for ctx in setups]
            return sum(values) >= count and min(values) >= 1

        async def warm():
            return await jobs_done(self.warm_jobs)

        await self.wait_for(warm, f"{self.warm_jobs} warm-up jobs", 400_000, step=self.sample_cycles)
        await self.host.write_global("COUNTER_CLEAR", 1)

        async def measured():
            return await jobs_done(self.window_jobs)

        await self.wait_for(measured, f"{self.window_jobs} measured jobs", self.window_cycles,
                            step=self.sample_cycles)
        seen = await snapshot(self.host, setups, names=("SVD_CYCLES", "JOBS_DONE", "JOBS_SUSPENDED",
                                                        "JOBS_RESUMED", "SAVES_CUT"))
        served = {ctx: values["SVD_CYCLES"] for ctx, values in seen.contexts.items()}
        self.logger.info(f"SVD_CYCLES {served}, counters {seen.contexts}, SVD_BUSY "
                         f"{100 * seen.svd_busy / seen.cycles:.1f}% over {seen.cycles} cycles")
        for ctx, (share, expected, deviation) in shares(served, self.weights).items():
            self.logger.info(f"context {ctx} weight {self.weights[ctx]}: share {share:.4f}, expected {expected:.4f}, "
                             f"deviation {100 * deviation:+.2f}%")
            if abs(deviation) > self.share_limit:
                self.errors.append(f"context {ctx} SVD share {share:.4f} is {100 * deviation:+.1f}% from "
                                   f"{expected:.4f}")
        suspended = sum(seen.contexts[ctx]["JOBS_SUSPENDED"] for ctx in self.preemptible)
        if not suspended:
            self.errors.append("no job was preempted in the window")
        for ctx in setups:
            if ctx not in self.preemptible and seen.contexts[ctx]["JOBS_SUSPENDED"]:
                self.errors.append(f"context {ctx} is not preemptible and had a job suspended")
            if seen.contexts[ctx]["SAVES_CUT"]:
                self.errors.append(f"context {ctx} had a save cut on a fault-free bus")
        self.outcomes.append("preempted")


@pyuvm.test()
class PreemptFairnessShort(PreemptFairness):
    expected_cycles = 261_000
    window_jobs = 100
    share_limit = 0.15
