import numpy as np
from cocotb.triggers import ClockCycles
from cocotb_coverage.coverage import CoverPoint

from cutoff_top import CutoffMixin
from filtered import rebuild_images, with_filter
from regmap import REGMAP
from scene import ContextSetup
from targets import small_acq
from ysr_model import cutoff, memory, preempt, svd
from ysr_model.cutoff import Adapt

SAVE_OFFSET = 0xE0000
TILE_READ_CLASS = 3
FRAME_CLASS = 2
IMAGE_CLASS = 4
LONG = 1
SHORT = 2
NEIGHBOUR = 3

OUTCOMES = ["preempted", "slack", "cut", "last_sweep"]
ABORT_POINTS = ["kill_save", "clear_save", "kill_suspended_unanswered", "clear_suspended_unanswered",
                "kill_suspended_answered", "clear_suspended_answered", "kill_restore", "clear_restore",
                "reset_save"]
FAULT_KINDS = ["save_write", "restore_read", "save_header", "save_cut", "run_refused"]


@CoverPoint("top.preempt.outcome", xf=lambda outcome: outcome, bins=OUTCOMES)
def cover_outcome(outcome):
    pass


@CoverPoint("top.preempt.abort", xf=lambda point: point, bins=ABORT_POINTS)
def cover_abort(point):
    pass


@CoverPoint("top.preempt.fault", xf=lambda kind: kind, bins=FAULT_KINDS)
def cover_fault(kind):
    pass


def long_setup(ctx=LONG, frames=32, hop=32, sweeps=4, weight=1, angles=1, ring_frames=64, outputs=True,
               writes=8, reads=8):
    # N = 32, the largest ensemble of the simulation build, run to its sweep limit
    setup = ContextSetup(ctx, small_acq(8, 8, angles, samples=48), frames=frames, hop=hop, lo=1, hi=frames,
                         ring_frames=ring_frames, ring_buffers=ring_frames // 2, frames_per_buffer=2, ring_block=8,
                         image_buffers=4, image_block=4, sweeps=sweeps, weight_svd=weight, bus_reads=reads,
                         bus_writes=writes)
    setup.tolerance = 0
    setup.threshold = 0
    setup.preemptible = True
    setup.save_base = setup.base + SAVE_OFFSET
    setup.adapt = Adapt()
    if outputs:
        with_filter(setup, ensemble=True, velocity=True, shift=4, buffers=4, buffer_blocks=1, block=4)
        setup.adapt = Adapt(depth=True, doppler=True, floor=True, lo_max=4, clutter_depth=100,
                            floor_depth=cutoff.FLOOR_DEPTH_MAX, noise_margin=24, doppler_threshold=1600)
        rebuild_images(setup, memory.velocity_bytes(setup.pixels) + cutoff.record_bytes(frames))
    return setup


def short_setup(ctx=SHORT, frames=8, hop=8, weight=8, ring_frames=32, sweeps=1):
    setup = ContextSetup(ctx, small_acq(8, 8, 1, samples=48), frames=frames, hop=hop, lo=1, hi=frames,
                         ring_frames=ring_frames, ring_buffers=ring_frames // 2, frames_per_buffer=2, ring_block=8,
                         image_buffers=16, image_block=4, sweeps=sweeps, weight_svd=weight)
    setup.tolerance = 0
    setup.preemptible = False
    setup.save_base = 0
    setup.adapt = Adapt()
    return setup


class PreemptMixin(CutoffMixin):
    """Programs preemption and follows saves and restores on the bus."""

    def end_of_elaboration_phase(self):
        super().end_of_elaboration_phase()
        self.memory.traffic_classes = {**self.memory.traffic_classes, preempt.SAVE_CLASS: "save",
                                       preempt.RESTORE_CLASS: "restore"}
        self.outcomes = []
        self.aborts = []
        self.faults = []
        self.images_saved = {}

    def check_phase(self):
        for outcome in self.outcomes:
            cover_outcome(outcome)
        for point in self.aborts:
            cover_abort(point)
        for kind in self.faults:
            cover_fault(kind)
        super().check_phase()

    # programming

    async def program_preempt(self, enable, slack=0):
        await self.host.write_global("PREEMPT", REGMAP.globals["PREEMPT"].pack(enable=int(enable), slack=slack))

    async def program_context_preempt(self, setup):
        await self.host.write_context(setup.ctx, "SAVE_BASE", setup.save_base)
        await self.host.write_context(setup.ctx, "PREEMPT_CFG", int(setup.preemptible))

    async def start_setups(self, setups, feature=True):
        # every context programmed first, then run in order, so that the contexts start together
        for setup in setups:
            self.add_context(setup)
            self.load_images(setup)
            self.memory.write_bytes(setup.save_base or setup.base + SAVE_OFFSET, bytes(preempt.save_bytes(32)))
            if getattr(setup, "filtered", None) is not None:
                self.load_filtered(setup)
            await self.host.program(setup)
            if getattr(setup, "filtered", None) is not None:
                await self.program_filter(setup)
            if setup.adapt.on:
                await self.program_cutoff(setup)
            if feature:
                await self.program_context_preempt(setup)
        for setup in setups:
            await self.host.run(setup.ctx)

    async def restart(self):
        await self.reset()
        self.board.reset_state(clear_history=True)
        self.board.stop_after.clear()
        self.board.stop_together = False
        self.memory.requests.clear()
        self.memory.write_responses.clear()
        self.memory.error_ranges.clear()
        self.images_saved = {}
        self.indexed = None

    # bus observation

    def by_kind(self, ctx, write, traffic_class):
        # requests sorted by context, direction and class as they arrive, because the tests poll them often
        if getattr(self, "indexed", None) is None:
            self.indexed = [0, {}, 0, {}]
        requests = self.memory.requests
        for request in requests[self.indexed[0]:]:
            self.indexed[1].setdefault((request.ctx, request.write, request.traffic_class), []).append(request)
        self.indexed[0] = len(requests)
        return self.indexed[1].get((ctx, write, traffic_class), [])

    def responses_by_id(self, ctx, traffic_class):
        if getattr(self, "indexed", None) is None:
            self.indexed = [0, {}, 0, {}]
        responses = self.memory.write_responses
        for cycle, ident, resp in responses[self.indexed[2]:]:
            self.indexed[3].setdefault(ident, []).append((cycle, resp))
        self.indexed[2] = len(responses)
        return self.indexed[3].get((ctx << 3) | traffic_class, [])

    def save_bursts(self, ctx, since=0):
        return [r for r in self.by_kind(ctx, True, preempt.SAVE_CLASS) if r.cycle >= since]

    def restore_reads(self, ctx, since=0):
        return [r for r in self.by_kind(ctx, False, preempt.RESTORE_CLASS) if r.cycle >= since]

    @staticmethod
    def split_at_base(requests, base):
        # a save or restore starts with its request at SAVE_BASE
        groups = []
        for request in requests:
            if request.address == base or not groups:
                groups.append([])
            groups[-1].append(request)
        return groups

    def saves(self, setup, since=0):
        return self.split_at_base(self.save_bursts(setup.ctx, since), setup.save_base)

    def restores(self, setup, since=0):
        return self.split_at_base(self.restore_reads(setup.ctx, since), setup.save_base)

    def save_responses(self, ctx):
        return self.responses_by_id(ctx, preempt.SAVE_CLASS)

    def tile_reads(self, ctx, since=0):
        return [r for r in self.by_kind(ctx, False, TILE_READ_CLASS) if r.cycle >= since]

    def image_starts(self, setups):
        # one entry per image, at the write of its buffer's first burst: (cycle, ctx, buffer)
        starts = []
        for setup in setups:
            first = {buffer.address: number for number, buffer in enumerate(setup.images)}
            for request in self.by_kind(setup.ctx, True, IMAGE_CLASS):
                if request.address in first:
                    starts.append((request.cycle, setup.ctx, first[request.address]))
        return sorted(starts)

    def job_order(self, setups):
        return [(ctx, number) for _, ctx, number in self.image_starts(setups)]

    def frame_ready_cycles(self, ctx):
        # frames of one burst each: the k-th frame response of the context ends frame k
        return [cycle for cycle, _ in self.responses_by_id(ctx, FRAME_CLASS)]

    async def watch_saves(self, setup):
        # copies the save area once every burst of a save has been answered, before a later save overwrites it
        answered = 0
        chunks = preempt.save_chunks(setup.frames)
        while True:
            await ClockCycles(self.dut.clk, 16)
            saves = self.saves(setup)
            responses = len(self.save_responses(setup.ctx))
            issued = 0
            for number, bursts in enumerate(saves):
                issued += len(bursts)
                if number >= answered and len(bursts) == chunks and responses >= issued:
                    self.images_saved[number] = self.memory.read_bytes(setup.save_base,
                                                                       preempt.save_bytes(setup.frames))
                    answered = number + 1

    # captured outputs of one job

    async def wait_job_outputs(self, setup, number=0, cycles=400_000):
        await self.wait_counter(setup.ctx, "IMAGES_WRITTEN", number + 1, cycles=cycles, step=64)
        sweeps = await self.host.read_context(setup.ctx, "JACOBI_RESULT")
        offdiag = await self.host.read_context(setup.ctx, "JACOBI_OFFDIAG")
        chosen = await self.host.read_context(setup.ctx, "CUTOFF_CHOSEN")
        if getattr(setup, "filtered", None) is not None and setup.filter_ensemble:
            async def filtered_status():
                return self.filtered_status(setup, number) != 0

            await self.wait_for(filtered_status, f"context {setup.ctx} filtered status {number}", 40_000, step=64)
        return self.job_outputs(setup, number, sweeps=sweeps, offdiag=offdiag, chosen=chosen)

    def job_outputs(self, setup, number, **registers):
        outputs = dict(registers)
        image = setup.images[number]
        outputs["image"] = self.memory.read_bytes(image.address, image.req_count)
        outputs["image_status"] = self.memory.read_word(setup.image_program.buffer_address(number) + 12)
        if getattr(setup, "filtered", None) is not None:
            buffer = setup.filtered[number]
            outputs["filtered"] = self.memory.read_bytes(buffer.address, buffer.req_count)
            outputs["filtered_status"] = self.filtered_status(setup, number)
        return outputs

    def compare_outputs(self, setup, number, seen, alone, what="its run without preemption"):
        for name, value in alone.items():
            if name not in seen:
                self.errors.append(f"context {setup.ctx} job {number}: {name} not captured")
                continue
            if seen[name] != value:
                detail = ""
                if isinstance(value, bytes):
                    first = next(k for k in range(min(len(value), len(seen[name]))) if value[k] != seen[name][k])
                    detail = f", first difference at byte {first:#x}"
                else:
                    detail = f": {seen[name]:#x} against {value:#x}"
                self.errors.append(f"context {setup.ctx} job {number}: {name} differs from {what}{detail}")

    def ensemble(self, setup, frames, number):
        return np.stack(frames[number * setup.hop:number * setup.hop + setup.frames])

    # save images

    def check_saved_images(self, setup, frames, job, saves):
        # every answered save of the job: layout, exact header and the solver state against the Gram matrix.
        # The sweep of a save is the first preemption point at which another context was selectable, which the
        # ports do not show, so it is taken from the header. Later saves lie at later sweeps, every save lies
        # before the last sweep, and a wrong count would change the sweeps of the resumed job's JACOBI_RESULT,
        # which is compared with the job alone.
        ensemble = self.ensemble(setup, frames, job)
        gram_re, gram_im = svd.gram(ensemble)
        previous = 0
        for number in range(saves):
            data = self.images_saved.get(number)
            if data is None:
                self.errors.append(f"context {setup.ctx}: save {number} was not answered in full")
                continue
            image = preempt.parse_image(data, setup.frames)
            want = image.header.sweeps
            if not previous < want < setup.sweeps:
                self.errors.append(f"context {setup.ctx} save {number}: header SWEEPS {want}, expected above "
                                   f"{previous} and below the sweep limit {setup.sweeps}")
            previous = max(previous, want)
            expected = preempt.expected_header(setup.ctx, job * setup.hop, setup.frames, want, gram_re,
                                               setup.threshold, setup.tolerance)
            problems = image.problems + preempt.check_header(image.header, expected)
            problems += preempt.check_store(image, gram_re, gram_im, setup.frames)
            for problem in problems:
                self.errors.append(f"context {setup.ctx} save {number}: {problem}")

    def check_restores(self, setup, restores):
        # each restore reads the save area once, in 256-byte requests in address order
        chunks = preempt.save_chunks(setup.frames)
        for number, reads in enumerate(restores):
            addresses = [r.address for r in reads]
            expected = [setup.save_base + preempt.CHUNK_BYTES * k for k in range(chunks)]
            if addresses != expected:
                self.errors.append(f"context {setup.ctx} restore {number}: {len(addresses)} reads, not the "
                                   f"{chunks} chunks of the save area in address order")
            if any(r.bytes != preempt.CHUNK_BYTES for r in reads):
                self.errors.append(f"context {setup.ctx} restore {number}: a read is not 256 bytes")

    def check_save_bursts(self, setup, saves, complete=True):
        chunks = preempt.save_chunks(setup.frames)
        for number, bursts in enumerate(saves):
            addresses = [r.address for r in bursts]
            expected = [setup.save_base + preempt.CHUNK_BYTES * k for k in range(len(bursts))]
            if addresses != expected or (complete and len(bursts) != chunks):
                self.errors.append(f"context {setup.ctx} save {number}: {len(bursts)} bursts, expected the "
                                   f"{chunks} chunks of the save area in address order")
            if any(r.bytes != preempt.CHUNK_BYTES for r in bursts):
                self.errors.append(f"context {setup.ctx} save {number}: a burst is not 256 bytes")

    async def check_preempt_counters(self, setup, suspended, resumed, cut, status=0):
        await self.check_counters(setup.ctx, jobs_suspended=suspended, jobs_resumed=resumed, saves_cut=cut)
        seen = await self.host.read_context(setup.ctx, "PREEMPT_STATUS")
        if seen != status:
            self.errors.append(f"context {setup.ctx} PREEMPT_STATUS {seen}, expected {status}")

    def latency(self, ctx, traffic_class):
        # longest cycles from a write request of the class to its response
        requests = [r.cycle for r in self.by_kind(ctx, True, traffic_class)]
        answers = [cycle for cycle, _ in self.responses_by_id(ctx, traffic_class)]
        return max((answer - request for request, answer in zip(requests, answers)), default=0)
