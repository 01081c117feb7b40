import cocotb
import numpy as np
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

from cutoff_top import (IRQ_RECORD_SKIPPED, IRQ_RUN_REFUSED, REFUSE_CUTOFF, CutoffMixin, CutoffScene, adapt_for_scene,
                        cover_cutoff_abort, cover_cutoff_outcome, cutoff_setup, predict_scene, scene_ensemble)
from filtered import IRQ_VELOCITY_SKIPPED, rebuild_images, with_filter
from regmap import DEAD_BIT, EVENT_DATA_READ, REGMAP, RUN_BIT
from tb import TopTest
from ysr_model import cutoff, memory, svd
from ysr_model.cutoff import Adapt

# rank-2 clutter, blood 30 dB below and noise 10 dB below the blood, every rank above the solver's resolution
RESOLVED_SCENE = dict(clutter_rank=2, clutter_to_blood_db=30.0, noise=100.0)
DEPTH_MARGIN = 16
DOPPLER_MARGIN = 256
FLOOR_MARGIN = 8
# the pass takes its count and 35 cycles, the scan and selection 2N + 14, and a record beat at most 11 cycles
PASS_EXTRA = 35
SCAN_EXTRA = 14
RECORD_BEAT_CYCLES = 11
# scene of the directed job near the edge of the accuracy domain
EDGE_SCENE_SEED = 6


def scene_shift(scene, setup):
    # filter shift from the blood level at the cutoffs that float64 predicts
    prediction = predict_scene(scene, setup)
    return svd.blood_level_shift(scene_ensemble(scene, setup, 0), prediction.lo, prediction.hi)


class CutoffTopTest(CutoffMixin, TopTest):
    async def recover(self, setup, dead=False):
        # the board is released at the stop, because a grant presented before it stays up until it is taken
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
        self.board.reset_state(clear_history=True)

    def require_margins(self, prediction, adapt):
        # a predicted outcome needs every deciding test clear of its threshold
        for name, value, limit, on in (("depth", prediction.depth_margin, DEPTH_MARGIN, adapt.depth),
                                       ("Doppler", prediction.doppler_margin, DOPPLER_MARGIN, adapt.doppler),
                                       ("floor", prediction.floor_margin, FLOOR_MARGIN, adapt.floor)):
            if on and value < limit:
                self.errors.append(f"scene: the {name} test is decided by {value:.1f}, below the margin {limit}")

    async def edge_job(self, ctx):
        # a one-rank selection [2, 3) whose gaps at lo and hi are 1.79 and 1.69 times the edge of the accuracy
        # domain; no rank passes the depth test, so lo is LO_MAX and hi is HI
        setup = cutoff_setup(ctx, frames=8, cols=8, rows=8, lo=2, hi=3,
                             adapt=Adapt(depth=True, lo_max=2, clutter_depth=4095))
        scene = CutoffScene(EDGE_SCENE_SEED, setup, clutter_rank=1, clutter_to_blood_db=30.0)
        frames = await self.run_cutoff_jobs(setup, 1, scene)
        chosen = self.check_cutoff_jobs(setup, frames, 1, domain=True)
        if chosen[0] is not None and chosen[0] != (2, 3):
            self.errors.append(f"directed job: lo, hi {chosen[0]}, expected 2, 3")
        await self.recover(setup)

    async def one_clean_job(self, ctx, scene_seed=5):
        # a job of another context after an abort, checked in full
        setup = cutoff_setup(ctx, frames=8, cols=8, rows=8, lo=0,
                             adapt=Adapt(depth=True, doppler=True, lo_max=4, clutter_depth=100,
                                         doppler_threshold=1600))
        scene = CutoffScene(scene_seed, setup, clutter_rank=2)
        frames = await self.run_cutoff_jobs(setup, 1, scene)
        chosen = self.check_cutoff_jobs(setup, frames, 1)
        if chosen[0] is not None:
            await self.check_chosen(setup, chosen[0])
        return chosen


class SceneTest(CutoffTopTest):
    clutter_to_blood_db = 50.0
    clutter_rank = 3
    noise = 0.7
    floor = False
    noise_margin = 24
    jobs = 2
    depth = True

    async def scenario(self):
        setup = cutoff_setup(0, frames=16, lo=0, hi=16)
        scene = CutoffScene(self.seed, setup, clutter_rank=self.clutter_rank,
                            clutter_to_blood_db=self.clutter_to_blood_db, noise=self.noise)
        setup.adapt = adapt_for_scene(scene, setup, self.clutter_rank, lo_max=8, floor=self.floor,
                                      noise_margin=self.noise_margin)
        setup.adapt.depth = self.depth
        predictions = [predict_scene(scene, setup, job) for job in range(self.jobs)]
        for prediction in predictions:
            self.require_margins(prediction, setup.adapt)
        frames = await self.run_cutoff_jobs(setup, self.jobs, scene)
        chosen = self.check_cutoff_jobs(setup, frames, self.jobs)
        for number, (prediction, pair) in enumerate(zip(predictions, chosen)):
            if pair is None:
                continue
            if pair[0] != prediction.lo or (self.floor and pair[1] != prediction.hi):
                self.errors.append(f"job {number}: lo, hi {pair}, float64 predicts {prediction.lo}, "
                                   f"{prediction.hi if self.floor else 'any'}")
            self.logger.info(f"job {number}: lo, hi {pair}, predicted {prediction.lo}, {prediction.hi}, "
                             f"margins {prediction.depth_margin:.0f}, {prediction.doppler_margin:.0f}, "
                             f"{prediction.floor_margin:.0f}")
        checked = [getattr(self.records.get((0, number)), "phases_checked", 0) for number in range(self.jobs)]
        self.logger.info(f"ranks with a phase bound checked against float64: {checked}")
        if not any(checked):
            self.errors.append("no rank of the scene has a phase bound, so no phase was checked against float64")
        if chosen[-1] is not None:
            await self.check_chosen(setup, chosen[-1])
        await self.check_counters(0, records_skipped=0, images_written=self.jobs)
        cover_cutoff_outcome("predicted")


@pyuvm.test()
class CutoffScene50dB(SceneTest):
    expected_cycles = 36_100


@pyuvm.test()
class CutoffScene30dB(SceneTest):
    expected_cycles = 43_400
    clutter_to_blood_db = 30.0
    clutter_rank = 2
    noise = 100.0
    floor = True
    noise_margin = 40


@pyuvm.test()
class CutoffDopplerFloor(CutoffScene30dB):
    depth = False


@pyuvm.test()
class CutoffRerunFixed(CutoffTopTest):
    expected_cycles = 66_700

    # the extension with the filtered ensemble and velocity, then the same scene with LO and HI fixed at the
    # recorded cutoffs in another context: every output bit-identical
    async def scenario(self):
        adaptive = cutoff_setup(0, frames=16, lo=0, hi=16, velocity=True)
        scene = CutoffScene(self.seed, adaptive, **RESOLVED_SCENE)
        adaptive.adapt = adapt_for_scene(scene, adaptive, 2, lo_max=8, floor=True, noise_margin=40)
        shift = scene_shift(scene, adaptive)
        with_filter(adaptive, shift=shift, velocity_room=False)
        frames = await self.run_cutoff_jobs(adaptive, 1, scene)
        chosen = self.check_cutoff_jobs(adaptive, frames, 1)[0]
        await self.recover(adaptive)
        if chosen is None:
            return

        fixed = cutoff_setup(1, frames=16, lo=chosen[0], hi=chosen[1], velocity=True)
        with_filter(fixed, shift=shift, velocity_room=False)
        same = CutoffScene(self.seed, adaptive, **RESOLVED_SCENE)
        await self.run_cutoff_jobs(fixed, 1, same)
        image_bytes = memory.image_bytes(adaptive.pixels) + memory.velocity_bytes(adaptive.pixels)
        first = self.memory.read_bytes(adaptive.images[0].address, image_bytes)
        second = self.memory.read_bytes(fixed.images[0].address, image_bytes)
        if first != second:
            self.errors.append("power or velocity image differs from the run at fixed cutoffs")
        self.check_behind(fixed, 0, image_bytes)
        program_a = memory.FilteredProgram(adaptive.filtered)
        program_b = memory.FilteredProgram(fixed.filtered)
        tiles = memory.frame_bytes(adaptive.pixels) // memory.TILE_BYTES
        results = [program_a.job(tiles, 16)]
        for placed_a, placed_b in zip(results[0]["placed"], program_b.job(tiles, 16)["placed"]):
            block_a = self.memory.read_bytes(program_a.address(placed_a), memory.block_bytes(16))
            block_b = self.memory.read_bytes(program_b.address(placed_b), memory.block_bytes(16))
            if block_a != block_b:
                self.errors.append(f"filtered block of tile {placed_a.tile} differs from the run at fixed cutoffs")
        adaptive.lo, adaptive.hi = chosen
        self.check_filtered_jobs(adaptive, frames, program_a, results)
        self.check_velocities(adaptive, frames, results, program_a)
        cover_cutoff_outcome("identical")


@pyuvm.test()
class CutoffOffIdentical(CutoffTopTest):
    expected_cycles = 26_000

    # every enable clear, the other cutoff registers set, beside a context whose cutoff registers keep their
    # reset values, both with the filtered ensemble and velocity: every byte written is the same
    async def scenario(self):
        setups = []
        for ctx in (0, 1):
            setup = cutoff_setup(ctx, frames=8, cols=8, rows=8, lo=1, hi=7, velocity=True)
            with_filter(setup, shift=5)
            setups.append(setup)
        setups[0].adapt = Adapt(lo_max=5, clutter_depth=77, floor_depth=300, noise_margin=12,
                                doppler_threshold=0x8000)
        scene = CutoffScene(self.seed, setups[0], clutter_rank=2)
        twin = CutoffScene(self.seed, setups[0], clutter_rank=2)
        self.board.stop_together = True
        for setup, source in zip(setups, (scene, twin)):
            self.board.stop_after[setup.ctx] = 16
            self.add_context(setup, source)
            self.load_images(setup)
            self.load_filtered(setup)
            await self.host.program(setup)
            await self.program_filter(setup)
        await self.program_cutoff(setups[0])
        for setup in setups:
            await self.host.run(setup.ctx)
        for setup in setups:
            await self.wait_frames(setup, 16)
            await self.wait_counter(setup.ctx, "IMAGES_WRITTEN", 2)
        await ClockCycles(self.dut.clk, 600)
        frames = self.check_frames(setups[0], required=16)
        for number in range(2):
            a = self.image_words(setups[0], number)
            b = self.image_words(setups[1], number)
            if a != b:
                self.errors.append(f"image buffer {number} differs from the context without the extension")
            for setup in setups:
                self.check_status(setup, number, record_expected=False)
                self.check_behind(setup, number, memory.image_bytes(setup.pixels) + memory.velocity_bytes(setup.pixels))
            ensemble = np.stack(frames[number * 8:number * 8 + 8])
            self.check_power_image(setups[0], number, ensemble, 1, 7)
        program_a = memory.FilteredProgram(setups[0].filtered)
        program_b = memory.FilteredProgram(setups[1].filtered)
        for job in range(2):
            for placed_a, placed_b in zip(program_a.job(1, 8)["placed"], program_b.job(1, 8)["placed"]):
                if self.memory.read_bytes(program_a.address(placed_a), memory.block_bytes(8)) != \
                        self.memory.read_bytes(program_b.address(placed_b), memory.block_bytes(8)):
                    self.errors.append(f"job {job}: filtered block differs from the context without the extension")
        for index in range(len(setups[0].filtered)):
            if self.filtered_status(setups[0], index) != self.filtered_status(setups[1], index):
                self.errors.append(f"filtered status {index} differs")
        for setup in setups:
            await self.check_chosen(setup, (1, 7))
            await self.check_counters(setup.ctx, records_skipped=0)
        cover_cutoff_outcome("identical")


@pyuvm.test()
class CutoffRecordSkipped(CutoffTopTest):
    expected_cycles = 43_400

    # buffers that take everything, the images but not the record, the power image alone and less. The grid is
    # 16 x 16 because on a one-tile grid the last size would be zero, a program error, and power + 256 would
    # still hold the velocity image.
    async def scenario(self):
        setup = cutoff_setup(0, frames=8, lo=0, hi=8, velocity=True,
                             adapt=Adapt(depth=True, lo_max=4, clutter_depth=60))
        with_filter(setup, ensemble=False, velocity=True, shift=5)
        power = memory.image_bytes(setup.pixels)
        velocity = memory.velocity_bytes(setup.pixels)
        record = cutoff.record_bytes(8)
        rebuild_images(setup, 0, sizes=[power + velocity + record, power + velocity + record - 256,
                                        power + velocity, power + 256, power - 256])
        scene = CutoffScene(self.seed, setup, clutter_rank=2)
        self.board.stop_after[0] = 40
        await self.start_cutoff(setup, scene)
        await self.wait_frames(setup, 40)
        await self.wait_counter(0, "JOBS_DONE", 5)
        await ClockCycles(self.dut.clk, 800)
        frames = self.check_frames(setup, required=40)
        for number in range(5):
            outcome = self.check_status(setup, number)
            ensemble = np.stack(frames[number * 8:number * 8 + 8])
            if outcome["kind"] == "dropped":
                continue
            if outcome["record"]:
                record = self.check_record(setup, number, ensemble)
                self.check_power_image(setup, number, ensemble, record.lo, record.hi)
            else:
                end = power + (velocity if outcome["kind"] == "both" else 0)
                self.check_behind(setup, number, end)
        await self.check_counters(0, records_skipped=3, velocities_skipped=1, images_dropped=1, images_written=4)
        cause = await self.host.read_context(0, "IRQ_CAUSE")
        if not cause & IRQ_RECORD_SKIPPED or not cause & IRQ_VELOCITY_SKIPPED:
            self.errors.append(f"IRQ_CAUSE {cause:#x} without the record and velocity skipped causes")
        cover_cutoff_outcome("skipped")


@pyuvm.test()
class CutoffCounterClear(CutoffTopTest):
    expected_cycles = 15_100

    # the first buffer holds the power image but not the record, the second both; with the next grant held,
    # COUNTER_CLEAR must clear RECORDS_SKIPPED and keep CUTOFF_CHOSEN of the second job
    async def scenario(self):
        setup = cutoff_setup(0, frames=8, cols=8, rows=8, lo=0,
                             adapt=Adapt(depth=True, doppler=True, lo_max=4, clutter_depth=100,
                                         doppler_threshold=1600))
        power = memory.image_bytes(setup.pixels)
        rebuild_images(setup, 0, sizes=[power, power + cutoff.record_bytes(8)])
        frames = await self.run_cutoff_jobs(setup, 2, CutoffScene(self.seed, setup, clutter_rank=2))
        outcomes = [self.check_status(setup, number) for number in range(2)]
        if not outcomes[0]["record_skipped"] or not outcomes[1]["record"]:
            self.errors.append("the image buffers do not give one skipped and one written record")
        ensemble = np.stack(frames[8:16])
        record = self.check_record(setup, 1, ensemble)
        self.check_power_image(setup, 1, ensemble, record.lo, record.hi)
        self.check_behind(setup, 0, power)
        await self.check_chosen(setup, (record.lo, record.hi))
        await self.check_counters(0, records_skipped=1, images_written=2, jobs_done=2)

        chosen = await self.host.read_context(0, "CUTOFF_CHOSEN")
        await self.host.write_global("COUNTER_CLEAR", 1)
        await self.check_counters(0, records_skipped=0, images_written=0, jobs_done=0, cutoff_chosen=chosen)
        cause = await self.host.read_context(0, "IRQ_CAUSE")
        if not cause & IRQ_RECORD_SKIPPED:
            self.errors.append(f"IRQ_CAUSE {cause:#x} lost the record-skipped cause at COUNTER_CLEAR")
        self.logger.info(f"CUTOFF_CHOSEN {chosen:#010x} kept across COUNTER_CLEAR, lo, hi {record.lo}, "
                         f"{record.hi}")
        cover_cutoff_outcome("skipped")


@pyuvm.test()
class CutoffRefused(CutoffTopTest):
    expected_cycles = 6_340

    async def scenario(self):
        setup = cutoff_setup(0, frames=8, cols=8, rows=8, lo=2, hi=6)
        self.add_context(setup, CutoffScene(self.seed, setup, clutter_rank=2))
        await self.host.program(setup)
        cases = [(Adapt(depth=True, lo_max=1), True), (Adapt(doppler=True, lo_max=6), True),
                 (Adapt(floor=True, lo_max=2, floor_depth=321), True), (Adapt(lo_max=7), False),
                 (Adapt(depth=True, lo_max=9, floor_depth=400), True),
                 (Adapt(depth=True, lo_max=5, floor_depth=400), False),
                 (Adapt(floor=True, lo_max=2, floor_depth=320), False)]
        for adapt, refused in cases:
            if cutoff.refused(8, 2, 6, adapt) != refused:
                self.errors.append(f"model and test disagree on {adapt}")
            setup.adapt = adapt
            await self.program_cutoff(setup)
            await self.host.write_context(0, "IRQ_CAUSE", 0xFFFFFFFF)
            await self.host.write_context(0, "CONTROL_SET", RUN_BIT)
            cause = await self.host.read_context(0, "REFUSE_CAUSE")
            state = await self.host.control(0)
            irq = await self.host.read_context(0, "IRQ_CAUSE")
            if refused:
                if cause != REFUSE_CUTOFF or state["run"] or not irq & IRQ_RUN_REFUSED:
                    self.errors.append(f"{adapt}: REFUSE_CAUSE {cause:#x}, control {state['raw']:#x}, IRQ {irq:#x}")
                cover_cutoff_outcome("refused")
            else:
                if cause or not state["run"]:
                    self.errors.append(f"{adapt}: refused with cause {cause:#x}")
                await self.host.stop(0)
                await self.recover(setup)
                self.board.reset_state(clear_history=True)


class AbortTest(CutoffTopTest):
    # context 0 with a long pass (N = 32, LO_MAX - LO = 31); the Gram reads end, the projection's first tile
    # is read at the start of the pass, and the abort is placed from that read
    kind = "clear"
    phase = "pass"

    def doomed_setup(self):
        return cutoff_setup(0, frames=32, cols=8, rows=8, lo=0, hi=32, sweeps=6,
                            adapt=Adapt(depth=True, doppler=True, floor=True, lo_max=31, clutter_depth=100,
                                        floor_depth=320, noise_margin=20, doppler_threshold=1600))

    async def scenario(self):
        setup = self.doomed_setup()
        pass_cycles = cutoff.pass_cycles(32, 0, 31)
        delay = pass_cycles // 3 if self.phase == "pass" else pass_cycles + 40
        self.board.stop_after[0] = 32
        await self.start_cutoff(setup, CutoffScene(self.seed, setup, clutter_rank=2))

        async def gram_read():
            return len(self.tile_reads(0)) >= 32

        await self.wait_for(gram_read, "the Gram reads of context 0", 300_000, step=8)
        await ClockCycles(self.dut.clk, 300)
        armed = self.memory.cycle
        ring = [(buffer.address, buffer.address + buffer.req_count) for buffer in setup.ring]
        if self.kind == "kill":
            self.memory.error_ranges += [(low, high, "read") for low, high in ring]
            self.memory.slow_down(reads=[(low, high, delay) for low, high in ring])

        async def projection_read():
            return len(self.tile_reads(0, since=armed)) > 0

        await self.wait_for(projection_read, "the projection's first read", 300_000, step=2)
        first = self.tile_reads(0, since=armed)[0].cycle
        if self.kind == "clear":
            await ClockCycles(self.dut.clk, max(0, delay - (self.memory.cycle - first)))
            await self.host.stop(0)
            # a grant presented before the stop stays up until the board takes it
            self.board.hold = False
            self.board.stop_after.clear()

            async def inactive():
                return not (await self.host.control(0))["active"]

            await self.wait_for(inactive, "context 0 inactive after the clear", 100_000, step=16)
        else:
            async def dead():
                return (await self.host.control(0))["dead"]

            await self.wait_for(dead, "context 0 dead", 20_000, step=16)
            state = await self.host.control(0)
            if state["event"] != EVENT_DATA_READ:
                self.errors.append(f"context 0 event {state['event']}, expected {EVENT_DATA_READ}")
        await ClockCycles(self.dut.clk, 400)
        if self.image_writes(0):
            self.errors.append(f"context 0 wrote image bursts after a {self.kind} placed in the {self.phase}")
        await self.check_counters(0, jobs_done=0, images_written=0, cutoff_chosen=0, records_skipped=0)
        self.memory.slow_reads = []
        await self.recover(setup, dead=self.kind == "kill")
        cover_cutoff_abort(f"{self.kind}_{self.phase}")
        cover_cutoff_outcome("aborted")
        self.setups.pop(0)
        await self.one_clean_job(1)


@pyuvm.test()
class CutoffClearInPass(AbortTest):
    expected_cycles = 51_800

    kind, phase = "clear", "pass"


@pyuvm.test()
class CutoffClearInScan(AbortTest):
    expected_cycles = 52_200

    kind, phase = "clear", "scan"


@pyuvm.test()
class CutoffKillInPass(AbortTest):
    expected_cycles = 50_800

    kind, phase = "kill", "pass"


@pyuvm.test()
class CutoffKillInScan(AbortTest):
    expected_cycles = 51_200

    kind, phase = "kill", "scan"


@pyuvm.test()
class CutoffResetInPass(AbortTest):
    expected_cycles = 49_300

    async def scenario(self):
        setup = self.doomed_setup()
        self.board.stop_after[0] = 32
        await self.start_cutoff(setup, CutoffScene(self.seed, setup, clutter_rank=2))

        async def projection_read():
            return len(self.tile_reads(0)) > 32

        await self.wait_for(projection_read, "the projection's first read", 300_000, step=2)
        await ClockCycles(self.dut.clk, cutoff.pass_cycles(32, 0, 31) // 3)
        self.dut.rst_n.value = 0
        for _ in range(6):
            await RisingEdge(self.dut.clk)
        self.board.reset_state(clear_history=True)
        self.board.stop_after.clear()
        self.dut.rst_n.value = 1
        read = cocotb.start_soon(self.host.read_context(0, "CUTOFF_ADAPT"))
        if await read != REGMAP.context["CUTOFF_ADAPT"].reset:
            self.errors.append("CUTOFF_ADAPT read in the first cycle after reset is not its reset value")
        for name in ("CUTOFF_CURVE", "CUTOFF_LEVELS", "CUTOFF_CHOSEN", "RECORDS_SKIPPED", "JOBS_DONE"):
            value = await self.host.read_context(0, name)
            if value != REGMAP.context[name].reset:
                self.errors.append(f"{name} = {value:#x} after reset")
        cover_cutoff_abort("reset_pass")
        self.setups.pop(0)
        await self.one_clean_job(2)


@pyuvm.test()
class CutoffRandom(CutoffTopTest):
    expected_cycles = 89_100

    async def scenario(self):
        rng = np.random.default_rng([self.seed, 77])
        for round_number in range(3):
            frames = int(rng.choice([8, 12, 16]))
            hi = int(rng.integers(2, frames + 1))
            lo = int(rng.integers(0, hi - 1))
            lo_max = int(rng.integers(lo, hi))
            enables = int(rng.integers(1, 8))
            adapt = Adapt(depth=bool(enables & 1), doppler=bool(enables & 2), floor=bool(enables & 4), lo_max=lo_max,
                          clutter_depth=int(rng.integers(0, 300)), floor_depth=int(rng.integers(0, 321)),
                          noise_margin=int(rng.integers(0, 80)), doppler_threshold=int(rng.integers(0, 32769)))
            ctx = round_number
            velocity = bool(rng.integers(0, 2))
            ensemble = bool(rng.integers(0, 2))
            setup = cutoff_setup(ctx, frames=frames, cols=8, rows=8, lo=lo, hi=hi, adapt=adapt, velocity=velocity)
            if velocity or ensemble:
                with_filter(setup, ensemble=ensemble, velocity=velocity, shift=5, velocity_room=False)
            scene = CutoffScene(self.seed + round_number, setup, clutter_rank=int(rng.integers(1, 4)),
                                clutter_to_blood_db=float(rng.choice([30.0, 50.0])))
            frames_written = await self.run_cutoff_jobs(setup, 2, scene)
            chosen = self.check_cutoff_jobs(setup, frames_written, 2, domain=True)
            if chosen[-1] is not None:
                await self.check_chosen(setup, chosen[-1])
            sweeps = await self.host.read_context(ctx, "JACOBI_RESULT")
            self.logger.info(f"round {round_number}: N {frames}, LO {lo}, LO_MAX {lo_max}, HI {hi}, enables "
                             f"{enables}, velocity {velocity}, ensemble {ensemble}, chosen {chosen}, last job "
                             f"{sweeps} sweeps")
            await self.recover(setup)
            cover_cutoff_outcome("consistent")
        self.check_domain_edge()


@pyuvm.test()
class CutoffCycles(CutoffTopTest):
    expected_cycles = 82_100

    # SVD_CYCLES of one job with the extension against the same frames in another context at LO and HI fixed
    # at the chosen cutoffs, so that the two jobs select the same columns and differ only in the pass, the
    # scan and the record beats
    async def scenario(self):
        figures = {}
        adaptive = cutoff_setup(0, frames=32, cols=8, rows=8, lo=0, hi=32, sweeps=6,
                                adapt=Adapt(depth=True, doppler=True, floor=True, lo_max=15, clutter_depth=100,
                                            floor_depth=320, noise_margin=20, doppler_threshold=1600))
        frames = await self.run_cutoff_jobs(adaptive, 1, CutoffScene(self.seed, adaptive, clutter_rank=2))
        chosen = self.check_cutoff_jobs(adaptive, frames, 1)[0]
        figures[0] = await self.host.read_context(0, "SVD_CYCLES")
        await self.recover(adaptive)
        if chosen is None:
            return

        fixed = cutoff_setup(1, frames=32, cols=8, rows=8, lo=chosen[0], hi=chosen[1], sweeps=6)
        await self.run_cutoff_jobs(fixed, 1, CutoffScene(self.seed, adaptive, clutter_rank=2))
        figures[1] = await self.host.read_context(1, "SVD_CYCLES")
        await self.recover(fixed)
        extra = figures[0] - figures[1]
        least = cutoff.pass_cycles(32, 0, 15)
        most = (cutoff.pass_cycles(32, 0, 15, PASS_EXTRA) + 2 * 32 + SCAN_EXTRA
                + RECORD_BEAT_CYCLES * cutoff.record_beats(32))
        self.logger.info(f"SVD_CYCLES {figures[0]} with the extension, {figures[1]} without, {extra} more; "
                         f"allowed {least} to {most}")
        if not least <= extra <= most:
            self.errors.append(f"the extension adds {extra} cycles to the job, the specification's figures give "
                               f"{least} to {most}")


@pyuvm.test()
class CutoffFilteredK20(CutoffTopTest):
    expected_cycles = 34_000

    # the filtered ensemble with K near 20 at N = 24, so that a coefficient store in the A half would cover the
    # first 20 diagonal entries; the record's eigenvalues must still be those of the solver
    async def scenario(self):
        setup = cutoff_setup(0, frames=24, cols=8, rows=8, lo=2, hi=24, velocity=True,
                             adapt=Adapt(depth=True, lo_max=4, clutter_depth=4095))
        scene = CutoffScene(self.seed, setup, **RESOLVED_SCENE)
        ensemble = scene_ensemble(scene, setup, 0)
        with_filter(setup, shift=svd.blood_level_shift(ensemble, 4, 24), velocity_room=False)
        frames = await self.run_cutoff_jobs(setup, 1, scene)
        chosen = self.check_cutoff_jobs(setup, frames, 1)[0]
        if chosen is not None:
            if chosen != (4, 24):
                self.errors.append(f"lo, hi {chosen}, expected 4, 24 (no rank passes a depth of 4095)")
            setup.lo, setup.hi = chosen
            program = memory.FilteredProgram(setup.filtered)
            results = [program.job(1, 24)]
            self.check_filtered_jobs(setup, frames, program, results)
            self.check_velocities(setup, frames, results, program)
        cover_cutoff_outcome("consistent")


@pyuvm.test()
class CutoffBesideOthers(CutoffTopTest):
    expected_cycles = 95_900

    # contexts 2 and 3 alone, then beside context 1 using the extension: their bytes are unchanged
    async def scenario(self):
        def neighbour(ctx):
            return cutoff_setup(ctx, frames=8, cols=8, rows=8, lo=1, hi=8, spare=0)

        solo = {}
        for ctx in (2, 3):
            setup = neighbour(ctx)
            await self.run_cutoff_jobs(setup, 2, CutoffScene(self.seed + ctx, setup))
            solo[ctx] = [self.image_words(setup, number) for number in range(2)]
            await self.recover(setup)
            self.setups.pop(ctx)
            self.memory.windows.pop(ctx, None)

        user = cutoff_setup(1, frames=16, cols=8, rows=8, lo=0, hi=16,
                            adapt=Adapt(depth=True, doppler=True, floor=True, lo_max=6, clutter_depth=100,
                                        floor_depth=320, noise_margin=24, doppler_threshold=1600))
        setups = [user, neighbour(2), neighbour(3)]
        self.board.stop_together = True
        for setup in setups:
            self.board.stop_after[setup.ctx] = setup.frames * 2
            scene = CutoffScene(self.seed + setup.ctx, setup, clutter_rank=2 if setup.ctx == 1 else 3)
            await self.start_cutoff(setup, scene, run=False)
        for setup in setups:
            await self.host.run(setup.ctx)
        for setup in setups:
            await self.wait_frames(setup, setup.frames * 2)
            await self.wait_images(setup, 2)
        await ClockCycles(self.dut.clk, 600)
        frames = self.check_frames(user, required=32)
        self.check_cutoff_jobs(user, frames, 2, domain=True)
        for ctx in (2, 3):
            for number in range(2):
                if self.image_words(self.setups[ctx], number) != solo[ctx][number]:
                    self.errors.append(f"context {ctx} image buffer {number} differs from its solo run")

        # the selections of context 1 lie outside the accuracy domain, so a directed job adds one near its edge
        for setup in setups:
            await self.recover(setup)
        self.board.stop_together = False
        await self.edge_job(4)
        self.check_domain_edge()
