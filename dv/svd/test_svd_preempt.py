import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
for path in (HERE, HERE.parent / "model"):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

import numpy as np  # noqa: E402
import pyuvm  # noqa: E402

from svd_base import SvdTest, record, synthetic  # noqa: E402
from svd_env import ContextSetup  # noqa: E402
from svd_models import save_chunks  # noqa: E402
from ysr_model import svd as svd_model  # noqa: E402

ADAPT = dict(depth=True, doppler=True, floor=True, lo_max=3, clutter_depth=64, floor_depth=320, noise_margin=0,
             doppler_threshold=3000)
MODE_RESTORE = 3


def fixed(frames):
    def generate(ctx):
        return list(frames)
    return generate


def job_setup(ctx, **options):
    values = dict(frames=8, hop=8, lo=0, hi=8, cols=8, rows=8, ring=16, sweeps=15, ensemble=True, velocity=True,
                  shift=4, adapt=ADAPT)
    values.update(options)
    return ContextSetup(ctx, **values)


class PreemptTest(SvdTest):
    """Preemption scenarios on two contexts against the same ensembles run alone without preemption."""

    def make_frames(self, setup, count=1, cbr_db=50.0):
        generate = synthetic(self.np_rng, setup, cbr_db)
        frames = []
        for _ in range(count):
            frames += generate(setup.ctx)
        return frames

    def outputs(self, ctx):
        # every output of the context's completed jobs, in job order
        env = self.env
        images = [image for image in env.sink.images if image["ctx"] == ctx]
        filtered = [job["blocks"] for job in env.filtered.jobs if job["ctx"] == ctx]
        results = [entry[1:] for entry in env.jobs.results if entry[0] == ctx]
        chosen = [entry[1:] for entry in env.jobs.chosen if entry[0] == ctx]
        vectors = [job["vectors"] for job in env.vectors.jobs if job["ctx"] == ctx]
        return dict(power=[image["beats"] for image in images], velocity=[image["velocity_beats"] for image in images],
                    record=[image["record_beats"] for image in images], frame=[image["frame"] for image in images],
                    filtered=filtered, result=results, chosen=chosen, vectors=vectors)

    def finished(self, ctx, count=1):
        # job_completed, which gives the chosen cutoffs, comes after the last beat of both streams
        outputs = self.outputs(ctx)
        return min(len(outputs["power"]), len(outputs["filtered"]), len(outputs["chosen"])) >= count

    def compare(self, got, reference, name):
        empty = [key for key in ("power", "result", "chosen", "vectors") if not reference[key]]
        assert not empty, f"{name}: the job run alone gave no {', '.join(empty)}"
        for key, values in reference.items():
            assert got[key] == values, f"{name}: {key} differs from the job run alone"

    async def reference(self, setups_and_frames, expected):
        # the ensembles run alone on spare contexts with preemption off
        self.env.set_preempt(False)
        for setup, frames in setups_and_frames:
            await self.start_context(setup, fixed(frames), limit=len(frames))
        contexts = [setup.ctx for setup, _ in setups_and_frames]
        counts = {setup.ctx: len(frames) // setup.frames for setup, frames in setups_and_frames}
        await self.env.run_until(lambda: all(self.finished(c, counts[c]) for c in contexts),
                                 expected, "reference jobs")
        outputs = {ctx: self.outputs(ctx) for ctx in contexts}
        for ctx in contexts:
            self.env.control.clear_run(ctx)
            self.env.source.stop(ctx)
        await self.env.run_until(lambda: not any(int(self.dut.busy.value) >> c & 1 for c in contexts), 100,
                                 "reference contexts idle")
        return outputs

    def check_model(self, setups):
        # The images against the float64 model at the cutoffs each job chose. A selection whose edge eigenvalues
        # lie closer than twice the solver's resolution of 2^-20 lambda_0 to their neighbours has no stated
        # accuracy (known issues, failing test top_cutoff), so its image is not compared.
        compared = dict.fromkeys(setups, 0)
        skipped = 0
        for image in self.env.sink.images:
            setup = setups.get(image["ctx"])
            if setup is None:
                continue
            chosen = [entry for entry in self.env.jobs.chosen if entry[0] == image["ctx"]]
            index = [i for i in self.env.sink.images if i["ctx"] == image["ctx"]].index(image)
            _, lo, hi = chosen[index]
            values, _ = svd_model.eigen_decomposition(self.env.ensemble(setup.ctx, image["frame"], setup.frames),
                                                      "eigh")
            resolution = 2.0 ** -20 * float(values[0])
            edges = [(lo - 1, lo), (hi - 1, hi)]
            apart = all(float(values[a] - values[b]) > 2 * resolution for a, b in edges if 0 <= a and b < setup.frames)
            if not (apart and (hi >= setup.frames or values[hi - 1] >= resolution)):
                self.dut._log.info(f"context {setup.ctx} image {index}: ranks {lo} to {hi - 1} not resolved, image "
                                   f"not compared with the model")
                skipped += 1
                continue
            at_cutoffs = ContextSetup(setup.ctx, frames=setup.frames, hop=setup.hop, lo=lo, hi=hi, cols=setup.cols,
                                      rows=setup.rows)
            error, _, _ = self.env.image_error(image, at_cutoffs)
            assert error <= -50.0, f"context {image['ctx']} image {error:.1f} dB from the model"
            compared[setup.ctx] += 1
        # every context of the test must have at least one job checked against the model
        missing = [ctx for ctx, count in compared.items() if count == 0]
        assert not missing, f"contexts {missing} have no image compared with the model ({skipped} unresolved)"
        self.model_figures = f"{sum(compared.values())} images within -50 dB of the model, {skipped} unresolved"
        index = dict.fromkeys(setups, 0)
        for job in self.env.gram.jobs:
            if job["done"] and job["ctx"] in setups:
                setup = setups[job["ctx"]]
                count = index[job["ctx"]]
                index[job["ctx"]] = count + 1
                self.env.check_gram(job, setup, count * setup.hop)
        missing = [ctx for ctx, count in index.items() if count == 0]
        assert not missing, f"contexts {missing} have no Gram matrix compared with the model"

    def check_save_image(self, ctx, setup, first_frame):
        area = self.env.port.save_areas[ctx]
        assert len(area) == save_chunks(setup.frames), f"save of {len(area)} chunks"
        header = area[0]
        words = [(header >> (32 * k)) & 0xFFFFFFFF for k in range(64)]
        assert words[0] == ctx and words[1] == first_frame and words[2] == setup.frames
        assert 1 <= words[3] < setup.sweeps, f"save after sweep {words[3]}"
        assert not any(words[10:]), "header words past EQUAL are not zero"

    def sched(self):
        return self.dut.u_svd.u_sched

    def running(self, ctx):
        sched = self.sched()
        return int(sched.job_active.value) == 1 and int(sched.job_ctx.value) == ctx

    async def start_pair(self, victim, victim_frames, other, other_frames):
        # the other context starts once the victim's job runs, so that its job can preempt the victim's
        self.env.set_preempt(True, 0)
        await self.start_context(victim, fixed(victim_frames), limit=len(victim_frames))
        await self.env.run_until(lambda: self.running(victim.ctx), 200, "victim job")
        await self.start_context(other, fixed(other_frames), limit=len(other_frames))

    async def release_victim(self):
        self.env.control.clear_run(0)
        self.env.source.stop(0)
        await self.env.run_until(lambda: not int(self.dut.busy.value) & 1 and self.env.source.held(0) == 0, 300,
                                 "victim released")


@pyuvm.test()
class PreemptOnceTest(PreemptTest):
    """A job preempted at one sweep boundary gives every output bit-identical to the same job run alone."""

    async def scenario(self):
        victim = job_setup(0, preemptible=True)
        other = job_setup(1)
        # At 50 dB the last selected eigenvalue of each job lies within twice the resolution of the next, so
        # neither image would be compared with the model. At 35 dB both jobs select ranks 2 to 6, clear of
        # their neighbours.
        victim_frames = self.make_frames(victim, cbr_db=35.0)
        other_frames = self.make_frames(other, cbr_db=35.0)
        reference = await self.reference([(job_setup(2), victim_frames), (job_setup(3), other_frames)], 9_000)
        await self.start_pair(victim, victim_frames, other, other_frames)
        await self.env.run_until(lambda: self.finished(0) and self.finished(1),
                                 12_000, "both jobs")
        preempt = self.env.preempt
        assert preempt.suspended[0] >= 1, "the victim was never suspended"
        assert preempt.resumed[0] == preempt.suspended[0] and preempt.cut[0] == 0
        assert preempt.suspended[1] == 0
        self.compare(self.outputs(0), reference[2], "preempted job")
        self.compare(self.outputs(1), reference[3], "other job")
        self.check_save_image(0, victim, 0)
        self.check_model({0: victim, 1: other})
        assert not int(self.dut.suspended.value)
        record("svd_preempt_once", f"{preempt.suspended[0]} suspension, outputs bit-identical to the job run alone, "
               f"{self.model_figures}")


@pyuvm.test()
class PreemptSeveralTest(PreemptTest):
    """A job preempted at several sweep boundaries by a context of higher weight with ensembles always ready."""

    async def scenario(self):
        # fixed cutoffs above the clutter rank, so that the preempted job's image is compared with the model
        fixed_cutoffs = dict(tolerance=0, sweeps=8, adapt=None, lo=2, hi=8)
        victim = job_setup(0, preemptible=True, **fixed_cutoffs)
        other = job_setup(1, weight=8, sweeps=2, ensemble=False, velocity=False, adapt=None, lo=1)
        victim_frames = self.make_frames(victim)
        other_frames = self.make_frames(other, 12)
        reference = await self.reference([(job_setup(2, **fixed_cutoffs), victim_frames)], 8_000)
        await self.start_pair(victim, victim_frames, other, other_frames)
        await self.env.run_until(lambda: self.finished(0), 40_000, "victim job")
        preempt = self.env.preempt
        assert preempt.suspended[0] >= 2, f"{preempt.suspended[0]} suspensions"
        assert preempt.resumed[0] == preempt.suspended[0]
        self.compare(self.outputs(0), reference[2], "preempted job")
        self.check_model({0: victim})
        record("svd_preempt_several", f"{preempt.suspended[0]} suspensions, outputs bit-identical, {self.model_figures}")


@pyuvm.test()
class PreemptOffTest(PreemptTest):
    """PREEMPT clear with a preemptible context, and PREEMPT set with none: the same job order and outputs, and no
    suspension."""

    options = ({}, dict(ensemble=False, velocity=False))

    async def scenario(self):
        runs = []
        frames = None
        for enable, contexts, preemptible in ((False, (0, 1), True), (True, (2, 3), False)):
            # Reseed the bus and sink models at each run set, so that both runs see the same stimulus and a
            # difference in job order comes from the design.
            self.env.reseed(self.seed)
            self.env.set_preempt(enable, 0)
            setups = [job_setup(contexts[0], preemptible=preemptible, hop=4, **self.options[0]),
                      job_setup(contexts[1], weight=2, hop=4, **self.options[1])]
            if frames is None:
                frames = [self.make_frames(setup, 4) for setup in setups]
            for setup, data in zip(setups, frames):
                await self.start_context(setup, fixed(data), limit=len(data) - 4)
            count = len(self.env.jobs.order)
            cycles = await self.env.run_until(lambda: len(self.env.jobs.order) - count >= 10, 45_000, "ten jobs")
            order = [contexts.index(ctx) for ctx in self.env.jobs.order[count:count + 10]]
            runs.append((order, [self.outputs(ctx) for ctx in contexts], cycles))
            for ctx in contexts:
                self.env.control.clear_run(ctx)
                self.env.source.stop(ctx)
            await self.env.run_until(lambda: not any(int(self.dut.busy.value) >> c & 1 for c in contexts), 100,
                                     "contexts idle")
        assert runs[0][0] == runs[1][0], f"job order {runs[0][0]} against {runs[1][0]}"
        assert runs[0][2] == runs[1][2], f"ten jobs in {runs[0][2]} cycles against {runs[1][2]}"
        for first, second in zip(runs[0][1], runs[1][1]):
            self.compare({key: value[:5] for key, value in second.items()},
                         {key: value[:5] for key, value in first.items()}, "second run")
        assert not any(self.env.preempt.suspended) and not any(self.env.preempt.cut)
        assert not self.env.save_dma.saves and not self.env.save_dma.aborts
        record(f"svd_{type(self).__name__}", f"job order {runs[0][0]} in both runs, outputs equal, no save, ten jobs "
               f"in {runs[0][2]} and {runs[1][2]} cycles")


@pyuvm.test()
class PreemptOffFixedTest(PreemptOffTest):
    """The same two runs on fixed cutoffs, without the filtered ensemble and velocity image."""

    options = (dict(adapt=None, lo=1, ensemble=False, velocity=False, sweeps=12),
               dict(adapt=None, lo=1, ensemble=False, velocity=False, sweeps=12))


@pyuvm.test()
class SaveCutTest(PreemptTest):
    """Write responses slower than the stream hold limit cut the save: the job continues in place, bit-identical,
    the cut is counted, and the job is not preempted again."""

    async def scenario(self):
        fixed_cutoffs = dict(tolerance=0, sweeps=6, adapt=None, lo=2, hi=8)
        victim = job_setup(0, preemptible=True, writes=2, **fixed_cutoffs)
        other = job_setup(1, weight=8, sweeps=2, ensemble=False, velocity=False, adapt=None, lo=1)
        victim_frames = self.make_frames(victim)
        other_frames = self.make_frames(other, 6)
        reference = await self.reference([(job_setup(2, **fixed_cutoffs), victim_frames)], 8_000)
        self.env.save_dma.latency = (600, 700)
        await self.start_pair(victim, victim_frames, other, other_frames)
        await self.env.run_until(lambda: self.finished(0), 20_000, "victim job")
        preempt = self.env.preempt
        assert len(self.env.save_dma.cuts) == 1, f"{len(self.env.save_dma.cuts)} cut saves"
        assert preempt.cut[0] == 1 and preempt.suspended[0] == 0 and preempt.resumed[0] == 0
        self.compare(self.outputs(0), reference[2], "job with a cut save")
        self.check_model({0: victim})
        record("svd_save_cut", f"save cut once and counted, the job continued in place bit-identical, "
               f"{self.model_figures}")


@pyuvm.test()
class HeaderMismatchTest(PreemptTest):
    """A save area overwritten between save and restore kills the context with EvtSaveHeader, and the other
    context's job is bit-identical to its run alone."""

    async def scenario(self):
        victim = job_setup(0, preemptible=True)
        other = job_setup(1)
        victim_frames = self.make_frames(victim)
        other_frames = self.make_frames(other)
        reference = await self.reference([(job_setup(3), other_frames)], 8_000)
        await self.start_pair(victim, victim_frames, other, other_frames)
        await self.env.run_until(lambda: int(self.dut.suspended.value) & 1, 6_000, "victim suspended")
        area = self.env.port.save_areas[0]
        area[0] ^= 1 << 32
        await self.env.run_until(lambda: self.env.control.dead & 1 and self.finished(1), 12_000,
                                 "header kill and other job")
        assert self.env.save_dma.header_kills == [0]
        assert not self.outputs(0)["power"], "the killed job wrote an image"
        assert (self.env.control.dead & 1) == 1
        self.compare(self.outputs(1), reference[3], "other job")
        await self.release_victim()
        assert not int(self.dut.suspended.value) & 1
        record("svd_header_mismatch", "restore refused with a header kill, other context bit-identical")


class StopTest(PreemptTest):
    """Kill or run clear of the preempted context at one point of its save and restore."""

    action = "kill"
    point = "save"

    def reached(self):
        env = self.env
        if self.point == "save":
            return env.save_dma.open is not None and env.save_dma.open["ctx"] == 0 and env.save_dma.open["beats"] >= 6
        if self.point == "suspended":
            return bool(int(self.dut.suspended.value) & 1) and not self.running(0)
        return (self.running(0) and int(self.dut.u_svd.job_resume.value) == 1 and
                any(req["ctx"] == 0 and req.get("restore") for req in env.port.queue))

    async def scenario(self):
        victim = job_setup(0, preemptible=True)
        other = job_setup(1)
        victim_frames = self.make_frames(victim)
        other_frames = self.make_frames(other)
        reference = await self.reference([(job_setup(3), other_frames)], 8_000)
        await self.start_pair(victim, victim_frames, other, other_frames)
        await self.env.run_until(self.reached, 8_000, f"victim {self.point}")
        if self.action == "kill":
            self.env.save_dma.kill(0, 0x02)
        self.env.control.clear_run(0)
        self.env.source.stop(0)
        await self.env.run_until(lambda: self.finished(1) and not int(self.dut.busy.value) & 1 and
                                 self.env.source.held(0) == 0, 12_000, "other job and victim released")
        assert not self.outputs(0)["power"] and not self.outputs(0)["filtered"], "the stopped job wrote output"
        assert not int(self.dut.suspended.value) & 1, "suspended still set"
        if self.point == "save":
            assert any(save["ctx"] == 0 for save in self.env.save_dma.aborts), "save not aborted"
            assert self.env.preempt.suspended[0] == 0
        if self.point == "restore":
            assert self.env.preempt.resumed[0] == 1
        assert not any(q["ctx"] == 0 for q in self.env.port.queue), "restore reads left outstanding"
        self.compare(self.outputs(1), reference[3], "other job")
        record(f"svd_{self.action}_{self.point}", "victim stopped and released, other context bit-identical")


@pyuvm.test()
class KillInSaveTest(StopTest):
    action, point = "kill", "save"


@pyuvm.test()
class RunClearInSaveTest(StopTest):
    action, point = "clear", "save"


@pyuvm.test()
class KillSuspendedTest(StopTest):
    action, point = "kill", "suspended"


@pyuvm.test()
class RunClearSuspendedTest(StopTest):
    action, point = "clear", "suspended"


@pyuvm.test()
class KillInRestoreTest(StopTest):
    action, point = "kill", "restore"


@pyuvm.test()
class RunClearInRestoreTest(StopTest):
    action, point = "clear", "restore"


class ErrorTest(PreemptTest):
    """An error response to a save write or a restore read kills the preempted context, and the other context's
    job is bit-identical to its run alone."""

    kind = "save"

    async def scenario(self):
        victim = job_setup(0, preemptible=True)
        other = job_setup(1)
        victim_frames = self.make_frames(victim)
        other_frames = self.make_frames(other)
        reference = await self.reference([(job_setup(3), other_frames)], 8_000)
        if self.kind == "save":
            self.env.save_dma.error_bursts.add((0, 2))
        else:
            self.env.port.read_errors.add((0, 1))
        await self.start_pair(victim, victim_frames, other, other_frames)
        await self.env.run_until(lambda: self.env.control.dead & 1 and self.finished(1), 12_000,
                                 "kill and other job")
        assert not self.outputs(0)["power"], "the killed job wrote an image"
        if self.kind == "save":
            assert not any(save.get("done") for save in self.env.save_dma.saves if save["ctx"] == 0)
        else:
            assert self.env.preempt.resumed[0] == 1 and not self.env.port.read_errors
        await self.release_victim()
        assert not int(self.dut.suspended.value) & 1
        self.compare(self.outputs(1), reference[3], "other job")
        record(f"svd_{self.kind}_error", "victim killed and released, other context bit-identical")


@pyuvm.test()
class SaveWriteErrorTest(ErrorTest):
    kind = "save"


@pyuvm.test()
class RestoreReadErrorTest(ErrorTest):
    kind = "restore"


@pyuvm.test()
class FreshTagTest(PreemptTest):
    """The resumed job takes a fresh tag: its first tag has meanwhile been taken by another context's job, which
    was killed with its tile reads late, and those returns are in flight when the job resumes."""

    async def scenario(self):
        sched = self.sched()
        victim = job_setup(0, preemptible=True)
        filler = ContextSetup(1, frames=8, hop=8, lo=1, hi=8, cols=8, rows=8, ring=16, weight=255, sweeps=2)
        stale = ContextSetup(2, frames=8, hop=8, lo=1, hi=8, cols=16, rows=16, ring=16, weight=255, sweeps=2)
        victim_frames = self.make_frames(victim)
        reference = await self.reference([(job_setup(3), victim_frames)], 8_000)
        self.env.set_preempt(True, 0)
        starts = []

        def watch(cycle):
            if int(sched.gram_start.value):
                starts.append(dict(ctx=int(sched.job_ctx.value), tag=int(sched.job_tag.value),
                                   mode=int(sched.gram_mode.value), cycle=cycle,
                                   stale=self.env.port.outstanding(2)))
        self.env.watchers.append(watch)
        await self.start_context(victim, fixed(victim_frames), limit=8)
        await self.env.run_until(lambda: self.running(0), 200, "victim job")
        first_tag = int(sched.job_tag.value)
        # fifteen jobs of the filler bring the tag round to the victim's first tag
        await self.start_context(filler, synthetic(self.np_rng, filler), limit=8 * 15)
        await self.env.run_until(lambda: sum(1 for s in starts if s["ctx"] == 1 and s["mode"] == 0) >= 15, 30_000,
                                 "filler jobs")
        await self.start_context(stale, synthetic(self.np_rng, stale), limit=8)
        await self.env.run_until(lambda: self.running(2) and self.env.port.outstanding(2) >= 3, 3_000,
                                 "stale job reading")
        stale_tag = int(sched.job_tag.value)
        assert stale_tag == first_tag, f"the stale job took tag {stale_tag}, the victim started with {first_tag}"
        # the late returns land while the victim restores
        self.env.port.delay(2, 60)
        self.env.control.kill(2)
        await self.env.run_until(lambda: self.finished(0), 12_000, "victim job")
        self.env.watchers.clear()
        resumed = [s for s in starts if s["ctx"] == 0 and s["mode"] == MODE_RESTORE]
        assert resumed, "the victim never resumed"
        assert resumed[0]["stale"] > 0, "no late return was in flight at the resume"
        assert resumed[0]["tag"] != first_tag
        self.compare(self.outputs(0), reference[3], "resumed job")
        record("svd_fresh_tag", f"first tag {first_tag} reused by a killed job, resumed with tag {resumed[0]['tag']} "
               f"while {resumed[0]['stale']} of its reads were late, outputs bit-identical")


@pyuvm.test()
class SuspendedReadyTest(PreemptTest):
    """A context whose only work is a suspended job is selected again without a new ready ensemble."""

    async def scenario(self):
        victim = job_setup(0, preemptible=True)
        other = job_setup(1)
        victim_frames = self.make_frames(victim)
        other_frames = self.make_frames(other)
        reference = await self.reference([(job_setup(2), victim_frames)], 8_000)
        # exactly one ensemble each, so that the victim has no ready ensemble once it is suspended
        await self.start_pair(victim, victim_frames, other, other_frames)
        await self.env.run_until(lambda: int(self.dut.suspended.value) & 1, 6_000, "victim suspended")
        await self.env.run_until(lambda: self.finished(0) and self.finished(1),
                                 12_000, "both jobs")
        assert self.env.preempt.resumed[0] == 1
        self.compare(self.outputs(0), reference[2], "resumed job")
        record("svd_suspended_ready", "suspended job resumed with no ready ensemble of its context")


@pyuvm.test()
class SaveRestoreTimingTest(PreemptTest):
    """Cycles from the preemption point to the hand-over and from the restore's start to the first step of the
    next sweep, against the bounds of the Timing section, with a fixed memory latency and nothing else on the
    bus."""

    latency = 40
    writes = 8
    # the tile port has no read limit, so it acts as the largest one
    reads = 16
    STATE_PARAM = 3

    async def scenario(self):
        env = self.env
        env.port.ready_rate = 1.0
        env.port.beat_rate = 1.0
        env.port.latency = (self.latency, self.latency)
        env.save_dma.ready_rate = 1.0
        env.save_dma.latency = (self.latency, self.latency)
        env.sink.ready_rate = 1.0
        env.filtered.ready_rate = 1.0
        sched = self.sched()
        jacobi = self.dut.u_svd.u_eigen.u_jacobi
        marks = {"held": [], "handover": [], "resume": [], "step": []}

        def watch(cycle):
            if int(self.dut.u_svd.jacobi_held.value):
                marks["held"].append(cycle)
            if int(self.dut.job_suspended.value) >> victim_ctx["ctx"] & 1:
                marks["handover"].append(cycle)
            if int(sched.gram_start.value) and int(sched.gram_mode.value) == MODE_RESTORE:
                marks["resume"].append(cycle)
            if len(marks["step"]) < len(marks["resume"]) and int(jacobi.state.value) == self.STATE_PARAM:
                marks["step"].append(cycle)
        victim_ctx = {"ctx": 0}
        env.watchers.append(watch)
        lines = []
        for frames, ctx, other_ctx in ((16, 0, 1), (8, 2, 3)):
            victim_ctx["ctx"] = ctx
            victim = job_setup(ctx, frames=frames, hop=frames, preemptible=True, writes=self.writes, ring=32)
            other = job_setup(other_ctx)
            env.set_preempt(True, 0)
            for key in marks:
                marks[key].clear()
            await self.start_context(victim, synthetic(self.np_rng, victim), limit=frames)
            await self.env.run_until(lambda: self.running(ctx), 200, "victim job")
            await self.start_context(other, synthetic(self.np_rng, other), limit=8)
            await self.env.run_until(lambda: self.finished(ctx) and
                                     self.finished(other_ctx), 12_000, "both jobs")
            assert marks["handover"] and marks["resume"] and marks["step"], f"marks {marks}"
            held = max(cycle for cycle in marks["held"] if cycle <= marks["handover"][0])
            save_cycles = marks["handover"][0] - held
            restore_cycles = marks["step"][0] - marks["resume"][0]
            half = (frames + 1) // 2
            blocks = half * (half + 1) // 2 + half * half
            beats = 4 * save_chunks(frames)
            latency = self.latency
            save_bound = beats * max(1, (latency + 4) / (4 * self.writes)) + 2 * latency + 64
            restore_bound = max(beats * max(1, (latency + 4) / (4 * self.reads)) + latency, blocks) + 2 * latency + 128
            lines.append(f"N = {frames}: save {save_cycles} (bound {save_bound:.0f}), restore {restore_cycles} "
                         f"(bound {restore_bound:.0f}, lower {half * half})")
            assert save_cycles <= save_bound, lines[-1]
            assert half * half <= restore_cycles <= restore_bound, lines[-1]
            for stopped in (ctx, other_ctx):
                env.control.clear_run(stopped)
                env.source.stop(stopped)
            await self.env.run_until(lambda: not int(self.dut.busy.value) >> ctx & 1, 200, "contexts idle")
        env.watchers.clear()
        record("svd_save_restore_cycles", f"L = {self.latency}, W = {self.writes}: " + ", ".join(lines))


@pyuvm.test()
class SuspendedCountTest(PreemptTest):
    """Four contexts of weights 1 to 8 with ensembles always ready, as in the top-level fairness run, and
    contexts 1 and 2 preemptible. A suspended context holds one ready ensemble fewer than the others, and its
    count must not fall until its job resumes (scheduler assertion suspended_takes_no_ensemble)."""

    async def scenario(self):
        env = self.env
        env.set_preempt(True, 0)
        weights = {0: 1, 1: 2, 2: 4, 3: 8}
        for ctx, weight in weights.items():
            setup = ContextSetup(ctx, frames=8, hop=4, lo=1, hi=8, cols=8, rows=8, ring=32, weight=weight, sweeps=2,
                                 tolerance=0, preemptible=ctx in (1, 2))
            await self.start_context(setup, synthetic(self.np_rng, setup), period=60)
        preempt = env.preempt
        await env.run_until(lambda: sum(preempt.resumed[1:3]) >= 2, 9_907, "two resumed jobs")
        assert preempt.suspended[0] == 0 and preempt.suspended[3] == 0, f"suspensions {preempt.suspended}"
        assert sum(preempt.cut) == 0
        record("svd_suspended_count", f"suspensions {preempt.suspended[1:3]} and resumptions {preempt.resumed[1:3]} "
               f"of contexts 1 and 2 beside two contexts that are not preemptible")
